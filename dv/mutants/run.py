#!/usr/bin/env python3
# Mutant runs

import argparse
import concurrent.futures
import csv
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
ENABLED = ROOT / "dv" / "mutants" / "units.txt"
WORK = ROOT / "build" / "mutants"

# Build each copy as make test builds its unit, so that the compiler cache holds every group that the
# fault leaves unchanged
BUILD_OPTIONS = ["--coverage"]


def enabled_units():
    # Units whose own tests pass take part in CI
    lines = ENABLED.read_text().splitlines() if ENABLED.exists() else []
    return {line.split("#", 1)[0].strip() for line in lines} - {""}


def find_line(row, lines):
    """Index of the row's line, followed by its old text when it moved, or the reason it cannot be found."""
    number = int(row["line"]) - 1
    if number < len(lines) and lines[number].strip() == row["old"]:
        return number, ""
    matches = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None, "line gone"
    if len(matches) > 1:
        # Several lines hold the old text: the line column must name one of them
        places = ", ".join(str(index + 1) for index in matches)
        return None, f"old text moved and is on lines {places}, set the line column"
    return matches[0], ""


def make_copy(row):
    """Copy the tree and apply the row's fault to the copy only; the copy, or None and the reason."""
    copy = WORK / f"m{row['id']}"
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, copy / folder, ignore=shutil.ignore_patterns("mutants"))
    path = copy / row["file"]
    if not path.is_file():
        return None, "file gone"
    lines = path.read_text().splitlines(keepends=True)
    number, reason = find_line(row, lines)
    if number is None:
        return None, reason
    indent = lines[number][: len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return copy, ""


def run_one(row, timeout, find=False):
    # Remove each copy once its run ends, because every copy holds a whole unit build
    try:
        return run_copy(row, timeout, find)
    except OSError as error:
        return row, f"could not run: {error}", "", 0.0
    finally:
        shutil.rmtree(WORK / f"m{row['id']}", ignore_errors=True)


def run_copy(row, timeout, find):
    copy, reason = make_copy(row)
    if copy is None:
        return row, reason, "", 0.0

    # Run the catching test on the copy, at the seed the table names, or at every seed of the test
    words = row["test"].split()
    build = words[0]
    command = [sys.executable, str(copy / "dv" / "run_tests.py"), "--test", build, "--timeout", str(timeout)]
    command += BUILD_OPTIONS
    if len(words) > 1:
        command += ["--seed", words[1]]
    if find:
        # Run every test of the unit to find one that catches the fault
        command = [sys.executable, str(copy / "dv" / "run_tests.py"), "--only", build.split("/")[0] + "/",
                   "--timeout", str(timeout)] + BUILD_OPTIONS
    result = subprocess.run(command, capture_output=True, text=True, stdin=subprocess.DEVNULL)
    output = result.stdout
    cpu = sum(float(value) for value in re.findall(r"^cpu: ([0-9.]+) s", output, re.MULTILINE))
    if "BUILD-FAIL" in output:
        return row, "no build", output, cpu
    if "timed out" in output:
        return row, "survived (time-out is no kill)", output, cpu
    counts = re.findall(r"^(\d+) passed, (\d+) failed$", output, re.MULTILINE)
    if not counts:
        return row, "unreadable result", output, cpu
    passed, failed = (int(value) for value in counts[-1])
    if failed > 0:
        if find:
            catchers = sorted(set(re.findall(r"^FAIL\s+(\S+ seed \d+)", output, re.MULTILINE)))
            return row, "killed by " + ", ".join(catchers), output, cpu
        return row, "killed", output, cpu
    if passed > 0:
        return row, "survived", output, cpu
    return row, "unreadable result", output, cpu


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--all", action="store_true", help="run every row, not only enabled units")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--find", nargs="*", help="ids to run against every test of their unit")
    parser.add_argument("--rows", nargs="+", help="run only these ids")
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    units = enabled_units()
    selected = [row for row in rows if args.all or row["unit"] in units]
    if args.rows:
        missing = sorted(set(args.rows) - {row["id"] for row in rows})
        if missing:
            print(f"mutants: no row {' '.join(missing)} in the table")
            return 1
        selected = [row for row in rows if row["id"] in args.rows]
    if args.find is not None:
        selected = [row for row in rows if row["id"] in args.find]
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            for row, outcome, output, cpu in pool.map(lambda r: run_one(r, args.timeout, True), selected):
                print(f"mutant {row['id']:>3} {row['file']}:{row['line']} {outcome}, {cpu:.1f} s cpu", flush=True)
                (WORK / f"m{row['id']}_find.log").write_text(output)
        return 0
    waived = [row for row in selected if row["status"].startswith("waived")]
    equivalent = [row for row in selected if row["status"].startswith("equivalent")]
    selected = [row for row in selected if not row["status"].startswith(("waived", "equivalent"))]
    print(f"mutants: {len(selected)} to run, {len(equivalent)} to prove, {len(waived)} waived, units {sorted(units)}",
          flush=True)

    killed = 0
    failures = []
    known = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, output, cpu in pool.map(lambda r: run_one(r, args.timeout), selected):
            print(f"mutant {row['id']:>3} {row['file']}:{row['line']} {row['operator']:16} {outcome}, "
                  f"{cpu:.1f} s cpu", flush=True)
            if outcome == "killed":
                killed += 1
                continue
            (WORK / f"m{row['id']}.log").write_text(output)
            if row["status"].startswith("known"):
                known.append(row)
            else:
                failures.append(row)

    # A row marked equivalent stands only while its proof passes. The import waits until here
    # because prove imports this module.
    import prove
    proved = 0
    for row in equivalent:
        outcome = prove.prove(row, args.jobs)
        print(f"mutant {row['id']:>3} {row['file']}:{row['line']} {row['operator']:16} {outcome}", flush=True)
        if outcome.startswith("proved equivalent"):
            proved += 1
        else:
            failures.append(row)

    # A listed survivor is a known issue, any other one fails the run
    for row in known:
        print(f"known issue: mutant {row['id']} {row['status']}")
    for row in waived:
        print(f"mutant {row['id']:>3} waived: {row['status']}")
    print(f"mutants: {killed} killed, {proved} proved equivalent, {len(known)} known survivors, {len(failures)} failed")
    return 0 if not failures and len(waived) <= 2 else 1


if __name__ == "__main__":
    sys.exit(main())
