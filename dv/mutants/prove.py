#!/usr/bin/env python3
# Equivalence proofs of drawn faults

import argparse
import csv
import pathlib
import subprocess
import sys

import run

PROOFS = run.ROOT / "dv" / "mutants" / "eqy"


def prove(row, jobs):
    template = PROOFS / f"row{row['id']}.eqy"
    if not template.is_file():
        return "no proof script"
    copy = run.make_copy(row)
    if copy is None:
        return "line gone"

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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="+", help="table ids with a proof script dv/mutants/eqy/row<id>.eqy")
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
        if outcome != "proved equivalent":
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
