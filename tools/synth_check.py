#!/usr/bin/env python3
"""Synthesis report check"""

import re
import sys
from pathlib import Path

ENDPOINT_COUNT = 10
MARGIN = 250.0


def fail(message):
    print(f"synth: FAILED, {message}")
    sys.exit(1)


def read_report(folder, name):
    path = folder / name
    if not path.is_file() or path.stat().st_size == 0:
        fail(f"report {name} is missing or empty")
    return path.read_text().splitlines()


def parse_results(lines):
    patterns = {
        "cells": r"cells (\d+)",
        "registers": r"registers (\d+)",
        "area": r"area (-?[0-9.]+)",
        "worst_slack": r"worst slack (-?[0-9.]+)",
        "total_negative_slack": r"total negative slack (-?[0-9.]+)",
    }
    figures = {}
    for key, pattern in patterns.items():
        for line in lines:
            match = re.fullmatch(pattern, line.strip())
            if match:
                figures[key] = float(match.group(1))
                break
        else:
            fail(f"no '{key}' line in results.rpt")
    return figures


def parse_worst_slack(lines):
    for line in lines:
        match = re.fullmatch(r"worst slack (-?[0-9.]+)", line.strip())
        if match:
            return float(match.group(1))
    fail("no worst slack in worst_slack.rpt")


def parse_endpoints(lines, name="endpoints.rpt", allow_empty=False):
    pattern = r"Endpoint (\S+), slack (-?[0-9.]+), from (\S+)"
    endpoints = []
    for line in lines:
        if not line.strip():
            continue
        # gatesyn writes this line alone when no endpoint is within the slack limit
        if allow_empty and line.strip() == "no path is found" and len([l for l in lines if l.strip()]) == 1:
            continue
        match = re.fullmatch(pattern, line.strip())
        if not match:
            fail(f"unparsed line in {name}: {line.strip()}")
        endpoints.append((match.group(3), match.group(1), float(match.group(2))))
    if not endpoints and not allow_empty:
        fail(f"{name} lists no endpoint")
    return endpoints


def parse_margin(folder):
    # Read the endpoints within the margin, which may be none
    path = folder / "margin.rpt"
    if not path.is_file():
        fail("report margin.rpt is missing")
    endpoints = parse_endpoints(path.read_text().splitlines(), "margin.rpt", allow_empty=True)
    units = {}
    for _, end, slack in endpoints:
        unit = end.split(".")[0] if "." in end else "top"
        count, worst = units.get(unit, (0, slack))
        units[unit] = (count + 1, min(worst, slack))
    return units


def check_log(lines):
    # Reject a constraint line that synthesis skipped, because the run is then timed against less than the SDC says.
    skipped = [line for line in lines if "SDC-002" in line or "SDC-006" in line]
    if skipped:
        for line in skipped:
            print(f"synth: {line}")
        fail("a constraint was not applied")
    errors = [line for line in lines if line.startswith("ERROR")]
    if errors:
        fail(f"the log holds {len(errors)} errors")


def main():
    arguments = [word for word in sys.argv[1:] if word != "--slack-after-layout"]
    slack_after_layout = len(arguments) != len(sys.argv) - 1
    if len(arguments) != 1:
        fail("usage: synth_check.py [--slack-after-layout] BUILD_FOLDER")
    folder = Path(arguments[0])

    # Check the log
    check_log(read_report(folder, "synth.log"))

    # Read the figures
    figures = parse_results(read_report(folder, "results.rpt"))
    worst = parse_worst_slack(read_report(folder, "worst_slack.rpt"))
    endpoints = parse_endpoints(read_report(folder, "endpoints.rpt"))
    if not (folder / "netlist.v").is_file():
        fail("no netlist was written")

    # Print the summary
    print(f"synth: cells {int(figures['cells'])}, registers {int(figures['registers'])}, "
          f"area {figures['area']:.1f} um2")
    print(f"synth: worst setup slack {worst:.1f} ps, total negative slack "
          f"{figures['total_negative_slack']:.1f} ps")
    print(f"synth: {min(len(endpoints), ENDPOINT_COUNT)} worst endpoints")
    print(f"{'slack (ps)':>11}  {'start point':<40}  end point")
    for start, end, slack in endpoints[:ENDPOINT_COUNT]:
        print(f"{slack:>11.1f}  {start:<40}  {end}")

    # Print the endpoints within the margin by unit
    units = parse_margin(folder)
    print(f"synth: {sum(count for count, _ in units.values())} endpoints within {MARGIN:.0f} ps of the clock")
    for unit, (count, slack) in sorted(units.items(), key=lambda item: item[1][1]):
        print(f"{slack:>11.1f}  {unit:<40}  {count} endpoints")

    # Judge setup slack
    if abs(worst - figures["worst_slack"]) > 0.1:
        fail(f"worst slack {worst} differs from results.rpt ({figures['worst_slack']})")
    if worst < 0 and slack_after_layout:
        print(f"synth: setup slack is negative ({worst:.1f} ps) before layout, which judges it")
    elif worst < 0:
        fail(f"setup slack is negative ({worst:.1f} ps)")
    print("synth: passed")


if __name__ == "__main__":
    main()
