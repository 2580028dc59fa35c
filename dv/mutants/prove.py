#!/usr/bin/env python3
# Equivalence proofs of drawn faults

import argparse
import csv
import pathlib
import re
import shutil
import subprocess
import sys

import run

PROOFS = run.ROOT / "dv" / "mutants" / "eqy"
MITERS = run.ROOT / "dv" / "mutants" / "sby"


def prove(row, jobs):
    if (MITERS / f"row{row['id']}.sby").is_file():
        return prove_from_reset(row)
    template = PROOFS / f"row{row['id']}.eqy"
    if not template.is_file():
        return "no proof script"
    copy, reason = run.make_copy(row)
    if copy is None:
        return reason

    # Gold reads the tree, gate the faulty copy, and both read the flat wrappers
    work = run.WORK / f"eqy_m{row['id']}"
    work.mkdir(parents=True, exist_ok=True)
    config = work / "proof.eqy"
    config.write_text(template.read_text().format(gold=run.ROOT, gate=copy, proofs=PROOFS))
    command = ["eqy", "-f", "-j", str(jobs), "-d", str(work / "run"), str(config)]
    print(f"mutant {row['id']}: {' '.join(command[:-2])} ... row{row['id']}.eqy", flush=True)
    with open(work / "eqy.log", "w") as log:
        result = subprocess.run(command, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL)
    text = (work / "eqy.log").read_text(errors="replace")
    for line in text.splitlines():
        if "Failed to prove" in line or "summary" in line or "DONE" in line:
            print("  " + line, flush=True)
    if result.returncode == 0 and "DONE (PASS, rc=0)" in text:
        return "proved equivalent"
    return f"not proved (eqy status {result.returncode}), see {(work / 'eqy.log').relative_to(run.ROOT)}"


def prove_from_reset(row):
    """Run the row's miter of the clean module against its faulty copy from reset."""
    copy, reason = run.make_copy(row)
    if copy is None:
        return reason

    # Rename the faulty module so that both copies elaborate side by side
    faulty = (copy / row["file"]).read_text()
    names = re.findall(r"^module\s+(\w+)", faulty, re.MULTILINE)
    if len(names) != 1:
        return f"cannot rename the module of {row['file']}"
    work = run.WORK / f"sby_m{row['id']}"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    gate_file = work / pathlib.Path(row["file"]).name
    gate_file.write_text(re.sub(rf"^module\s+{names[0]}\b", f"module {names[0]}_gate", faulty, flags=re.MULTILINE))

    template = MITERS / f"row{row['id']}.sby"
    config = work / "proof.sby"
    config.write_text(template.read_text().format(gold=run.ROOT, gate_file=gate_file, proofs=MITERS))
    command = ["sby", "-f", "-d", str(work / "run"), str(config)]
    print(f"mutant {row['id']}: sby ... row{row['id']}.sby", flush=True)
    with open(work / "sby.log", "w") as log:
        result = subprocess.run(command, cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                stdin=subprocess.DEVNULL)
    text = (work / "sby.log").read_text(errors="replace")
    for line in text.splitlines():
        if "summary" in line or "DONE" in line:
            print("  " + line.split("] ", 1)[-1], flush=True)

    # Only a finished induction proves; a base case alone is a bounded check
    if result.returncode == 0 and "DONE (PASS, rc=0)" in text and "successful proof by k-induction" in text:
        return "proved equivalent from reset"
    return f"not proved (sby status {result.returncode}), see {(work / 'sby.log').relative_to(run.ROOT)}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="+", help="table ids with a proof script sby/row<id>.sby or eqy/row<id>.eqy")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    with run.TABLE.open() as handle:
        rows = {row["id"]: row for row in csv.DictReader(handle, delimiter="\t")}
    failed = 0
    for ident in args.ids:
        if ident not in rows:
            print(f"mutant {ident}: not in the table")
            failed += 1
            continue
        outcome = prove(rows[ident], args.jobs)
        print(f"mutant {ident:>3} {rows[ident]['file']}:{rows[ident]['line']} {outcome}", flush=True)
        if not outcome.startswith("proved equivalent"):
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
