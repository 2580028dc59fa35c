#!/usr/bin/env python3
"""Read the layout reports of one unit and fail on anything missing, unreadable or out of limits."""

import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

SLACK = re.compile(r"slack (\S+) (setup|hold) worst (-?\d+\.\d+) total (-?\d+\.\d+) failing (\d+)$")
NETS = re.compile(r"nets routed (\d+) unrouted (\d+)$")
CELLS = re.compile(r"cells (\d+)$")
DESIGN = re.compile(r"design (\S+)$")
DRC_COUNT = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.?$")


def fail(message):
    print(f"check: FAILED: {message}")
    return 1


def read_signoff(path, top):
    """The figures written after the final report, one line each, ending with 'end'."""
    figures = {"slack": {}}
    lines = path.read_text().splitlines()
    if not lines or lines[-1] != "end":
        raise ValueError(f"{path.name} does not end with its end line")
    for number, line in enumerate(lines[:-1], 1):
        if match := SLACK.match(line):
            corner, check = match.group(1), match.group(2)
            figures["slack"][(corner, check)] = {
                "worst": float(match.group(3)),
                "total": float(match.group(4)),
                "failing": int(match.group(5)),
            }
        elif match := NETS.match(line):
            figures["routed"], figures["unrouted"] = int(match.group(1)), int(match.group(2))
        elif match := CELLS.match(line):
            figures["cells"] = int(match.group(1))
        elif match := DESIGN.match(line):
            if match.group(1) != top:
                raise ValueError(f"{path.name} is of {match.group(1)}, not {top}")
            figures["design"] = top
        else:
            raise ValueError(f"{path.name}:{number}: cannot parse '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in figures["slack"]:
                raise ValueError(f"{path.name} has no {check} slack at {corner}")
    for key in ("design", "routed", "cells"):
        if key not in figures:
            raise ValueError(f"{path.name} has no {key} line")
    return figures


def read_drc(log_path):
    """The violation count of the last detailed route iteration in the route log."""
    counts = []
    for line in log_path.read_text(errors="replace").splitlines():
        if "Number of violations" in line:
            match = DRC_COUNT.search(line.strip())
            if not match:
                raise ValueError(f"{log_path.name}: cannot parse '{line.strip()}'")
            counts.append(int(match.group(1)))
    if not counts:
        raise ValueError(f"{log_path.name} gives no violation count")
    return counts[-1]


def main():
    if len(sys.argv) != 4:
        print("usage: check_reports.py FLOW_DIR UNIT TOP")
        return 2
    flow = pathlib.Path(sys.argv[1])
    unit, top = sys.argv[2], sys.argv[3]
    reports = flow / "reports" / "asap7" / unit / "base"
    logs = flow / "logs" / "asap7" / unit / "base"
    signoff = reports / "6_signoff.rpt"
    drc_report = reports / "5_route_drc.rpt"
    route_log = logs / "5_2_route.log"

    print(f"check: {unit} from {reports}")
    for path in (signoff, route_log):
        if not path.is_file():
            return fail(f"{path.name} is missing")
    try:
        figures = read_signoff(signoff, top)
        drc = read_drc(route_log)
    except ValueError as error:
        return fail(str(error))

    # The report of the last iteration lists each violation, and must agree with the log
    listed = 0
    if drc_report.is_file():
        listed = sum(1 for line in drc_report.read_text().splitlines() if line.startswith("violation type"))
    figures["drc"] = drc

    problems = []
    for (corner, check), slack in sorted(figures["slack"].items()):
        print(f"check: {corner} {check:5} worst {slack['worst']:9.1f} ps  total {slack['total']:10.1f} ps"
              f"  failing endpoints {slack['failing']}")
        if slack["worst"] < 0 or slack["total"] < 0 or slack["failing"] > 0:
            problems.append(f"negative {check} slack at {corner}")
    print(f"check: cells {figures['cells']}, nets routed {figures['routed']}, unrouted {figures['unrouted']}, "
          f"router DRC violations {drc} ({listed} listed in {drc_report.name})")
    if figures["unrouted"] > 0:
        problems.append(f"{figures['unrouted']} nets unrouted")
    if drc > 0 or listed > 0:
        problems.append(f"{max(drc, listed)} router DRC violations")

    summary = {
        "unit": unit,
        "cells": figures["cells"],
        "routed": figures["routed"],
        "unrouted": figures["unrouted"],
        "drc": drc,
        "slack": {f"{corner} {check}": value for (corner, check), value in figures["slack"].items()},
    }
    (flow / "figures.json").write_text(json.dumps(summary, indent=1) + "\n")

    if problems:
        return fail(", ".join(problems))
    print("check: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
