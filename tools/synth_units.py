#!/usr/bin/env python3
"""Synthesis figures by unit"""

import re
import sys
from pathlib import Path

# Cells that hold state, by the ASAP7 cell names
REGISTER_CELL = re.compile(r"(ASYNC_)?DFF|DHL|DLL|SDF")
MACRO_CELL = re.compile(r"fake(ram|regfile)")


def fail(message):
    print(f"synth_units: FAILED, {message}")
    sys.exit(1)


def parse_hierarchy(lines):
    """Read each module's own cells, registers, area and submodules from cells_hier.rpt."""
    modules = {}
    top = None
    current = None
    in_submodules = False
    for line in lines:
        text = line.strip()
        if not text:
            continue
        header = re.fullmatch(r"=== (.+) ===", text)
        if header:
            name = header.group(1)
            current = None if name == "design hierarchy" else name
            in_submodules = False
            if current is not None:
                modules[current] = {"cells": 0, "area": 0.0, "registers": 0, "macros": 0,
                                    "submodules": {}}
            continue
        top_line = re.fullmatch(r"Chip area for top module '\\?(\S+)': [0-9.]+", text)
        if top_line:
            top = top_line.group(1)
            continue
        if current is None:
            continue
        module = modules[current]
        total = re.fullmatch(r"(\d+)\s+([0-9.]+) cells", text)
        if total:
            module["cells"] = int(total.group(1))
            module["area"] = float(total.group(2))
            continue
        if re.fullmatch(r"\d+\s+- submodules", text):
            in_submodules = True
            continue
        submodule = re.fullmatch(r"(\d+)\s+-\s+(\S+)", text)
        if submodule and in_submodules:
            module["submodules"][submodule.group(2)] = int(submodule.group(1))
            continue
        cell = re.fullmatch(r"(\d+)\s+[0-9.]+\s+(\S+)", text)
        if cell:
            count, name = int(cell.group(1)), cell.group(2)
            if REGISTER_CELL.match(name):
                module["registers"] += count
            if MACRO_CELL.match(name):
                module["macros"] += count
            continue
        if re.fullmatch(r"\d+\s+- (ports|port bits)", text) or text.startswith("Chip area") \
                or text.startswith("of which"):
            continue
        fail(f"unparsed line in cells_hier.rpt: {text}")
    if top is None or top not in modules:
        fail("cells_hier.rpt names no top module")
    return modules, top


def totals(modules, name, seen=()):
    """Sum a module with every module below it."""
    if name not in modules:
        fail(f"module {name} is used but not reported")
    if name in seen:
        fail(f"module {name} contains itself")
    module = modules[name]
    sums = {key: module[key] for key in ("cells", "area", "registers", "macros")}
    for child, count in module["submodules"].items():
        below = totals(modules, child, seen + (name,))
        for key in sums:
            sums[key] += count * below[key]
    return sums


def main():
    if len(sys.argv) != 2:
        fail("usage: synth_units.py BUILD_FOLDER")
    folder = Path(sys.argv[1])
    path = folder / "cells_hier.rpt"
    if not path.is_file() or path.stat().st_size == 0:
        fail("report cells_hier.rpt is missing or empty")
    modules, top = parse_hierarchy(path.read_text().splitlines())

    # Split the top into its own cells and the units below it
    rows = []
    own = {key: modules[top][key] for key in ("cells", "area", "registers", "macros")}
    rows.append((f"{top} (own cells)", 1, own))
    for child, count in sorted(modules[top]["submodules"].items()):
        rows.append((child, count, totals(modules, child)))
    whole = totals(modules, top)

    # Write the table
    lines = [f"{'unit':<40} {'copies':>6} {'cells':>9} {'registers':>9} {'macros':>6} {'area um2':>11}"]
    for name, count, sums in rows:
        lines.append(f"{name:<40} {count:>6} {count * sums['cells']:>9} "
                     f"{count * sums['registers']:>9} {count * sums['macros']:>6} "
                     f"{count * sums['area']:>11.1f}")
    lines.append(f"{'whole design':<40} {1:>6} {whole['cells']:>9} {whole['registers']:>9} "
                 f"{whole['macros']:>6} {whole['area']:>11.1f}")
    (folder / "units.rpt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))


if __name__ == "__main__":
    main()
