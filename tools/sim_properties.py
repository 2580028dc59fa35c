#!/usr/bin/env python3
"""Run unit testbenches in Poppy, four-state, with the bound checkers and their assertions on."""

import argparse
import concurrent.futures
import os
import pathlib
import shlex
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "properties"


def read_tests(unit):
    """Lines of tests.txt are NAME [SEED] [known: reason]; # starts a comment."""
    unit, _, module = unit.partition(":")
    path = ROOT / "dv" / "unit" / unit / "tests.txt"
    if not path.is_file():
        raise SystemExit(f"properties: {path.relative_to(ROOT)} not found")
    tests = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        known = None
        if "known:" in line:
            line, known = line.split("known:", 1)
            known = known.strip() or "no reason given"
        words = line.split()
        if len(words) not in (1, 2) or (len(words) == 2 and not words[1].isdigit()):
            raise SystemExit(f"properties: {path.relative_to(ROOT)}:{number}: cannot read '{line}'")
        seed = int(words[1]) if len(words) == 2 else 1
        tests.append((unit, module, words[0], seed, known))
    return tests


def run(simulator, unit, module, name, seed, timeout):
    """Compile and run one test, and judge its log."""
    command = shlex.split(simulator) + [
        "-f", f"dv/unit/{unit}/files.f", "+define+KGW_SIM", "--top", "tb",
        f"+test={name}", f"+seed={seed}",
    ]
    # Start every instance of the module from random two-state values drawn with the test's seed
    if module:
        command += [f"--two-state=random:{seed}", "--two-state-module", module]
        log_path = BUILD / f"{unit}_{name}_{seed}_random.log"
    else:
        log_path = BUILD / f"{unit}_{name}_{seed}.log"
    start = time.time()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    seconds = time.time() - start
    lines = log_path.read_text(errors="replace").splitlines()
    failed_assertions = [line for line in lines if line.startswith("ERROR:") and ".sv:" in line]
    if code is None:
        reason = f"timed out after {timeout} s"
    elif failed_assertions:
        reason = f"{len(failed_assertions)} assertion failures, first: {failed_assertions[0]}"
    elif code != 0:
        reason = f"exit status {code}"
    elif any(line.startswith("ERROR") for line in lines):
        reason = "error reported"
    elif not any(line.strip() == "TEST PASSED" for line in lines):
        reason = "no TEST PASSED line"
    else:
        reason = ""
    if reason:
        reason += f", see {log_path.relative_to(ROOT)}"
    return unit, module, name, seed, reason, seconds


def label(unit, module, name):
    """Name a test, and the module that starts from random values."""
    return f"{unit}/{name}" + (f" ({module} from random values)" if module else "")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", default="poppy sim", help="simulator command")
    parser.add_argument("--timeout", type=int, default=900, help="seconds allowed per test")
    parser.add_argument("units", nargs="+",
                        help="unit testbench folders under dv/unit, each as UNIT, or as UNIT:MODULE "
                             "to start the instances of MODULE from random two-state values")
    args = parser.parse_args()

    BUILD.mkdir(parents=True, exist_ok=True)
    tests = []
    for unit in args.units:
        tests += read_tests(unit)
    runnable = [test for test in tests if test[4] is None]
    for unit, module, name, seed, known in tests:
        if known is not None:
            print(f"properties: {label(unit, module, name)} seed {seed} not run, known issue: {known}")

    workers = max(1, len(os.sched_getaffinity(0)))
    print(f"properties: {len(runnable)} tests of {', '.join(args.units)} on {workers} cores", flush=True)
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        futures = [pool.submit(run, args.sim, unit, module, name, seed, args.timeout)
                   for unit, module, name, seed, _ in runnable]
        for future in concurrent.futures.as_completed(futures):
            unit, module, name, seed, reason, seconds = future.result()
            if reason:
                failed += 1
                print(f"properties: {label(unit, module, name)} seed {seed} FAILED in {seconds:.0f} s: {reason}",
                      flush=True)
            else:
                print(f"properties: {label(unit, module, name)} seed {seed} passed in {seconds:.0f} s", flush=True)
    print(f"{len(runnable) - failed} passed, {failed} failed")
    return 1 if failed or not runnable else 0


if __name__ == "__main__":
    sys.exit(main())
