#!/usr/bin/env python3
"""Build every testbench with Verilator and run its tests in parallel."""

import argparse
import concurrent.futures
import heapq
import json
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "sim"
TIMES = BUILD / "times.json"
COVERAGE = BUILD / "coverage"
RESULTS = BUILD / "results.json"
CPU = BUILD / "cpu.json"

# Seconds assumed for a test that has no recorded time, so that top-level tests start first
DEFAULT_SECONDS = {"top": 600.0}
UNIT_DEFAULT_SECONDS = 10.0

# Generated .cpp files are compiled in this many groups, whatever the cores, so that a mutant's copy
# compiles the same files as the build it was copied from and finds them in the compiler cache
OUTPUT_GROUPS = 4

# Compile the simulator's runtime library at -O2 rather than its default of -Os, so that the assertion
# control query, which every state of a concurrent sequence makes each clock, has its helpers inlined
RUNTIME_OPTIONS = ["OPT_GLOBAL=-O2"]

# Optimization of the generated model, -Os unless a build is listed. The top level's four groups took over
# 2,000 s of CPU to compile at -O2, against 962 s at -Os. These unit testbenches are compiled at -O0,
# because their tests are short enough that running them several times slower costs less CPU than the
# compiler saves. The drawn faults build with the same options, so that they find the unit build's objects
# in the compiler cache.
QUICK_BUILDS = ("can_egress", "cell_fabric", "eth_ingress", "host_port", "regs", "time_base", "unpacker")
MODEL_OPTIMIZATION = {name: "-O0" for name in QUICK_BUILDS}


def make_options(name):
    return RUNTIME_OPTIONS + [f"OPT_FAST={MODEL_OPTIMIZATION.get(name, '-Os')}"]


# Line and branch points of the design and the cover properties of the checkers and the testbench
COVERAGE_OPTIONS = ["--coverage-line", "--coverage-user", "dv/coverage.vlt"]

# Build options of single testbenches. Eager inlining copies every task body into each call, which made the
# unpacker testbench's initial process one 13 MB function that took 620 s of CPU to compile, against 150 s
# with only small tasks inlined. The other builds took about as long either way and keep the default.
BUILD_OPTIONS = {"unpacker": ["-fno-inline-funcs-eager"]}


class Test:
    def __init__(self, build, name, seed, known):
        self.build = build
        self.name = name
        self.seed = seed
        self.known = known
        self.passed = False
        self.seconds = 0.0
        self.cpu = 0.0
        self.reason = ""

    @property
    def label(self):
        return f"{self.build}/{self.name} seed {self.seed}"


def find_builds():
    """Each folder with files.f and tests.txt is one simulator build."""
    folders = sorted(p for p in (ROOT / "dv" / "unit").glob("*") if p.is_dir()) + [ROOT / "dv" / "top"]
    builds = {}
    for folder in folders:
        if (folder / "files.f").is_file() and (folder / "tests.txt").is_file():
            name = "top" if folder.name == "top" and folder.parent.name == "dv" else folder.name
            builds[name] = folder
    return builds


def read_tests(build, folder):
    """Lines are NAME [SEED] [known: reason]; # starts a comment."""
    tests = []
    for number, line in enumerate((folder / "tests.txt").read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        known = None
        if "known:" in line:
            line, known = line.split("known:", 1)
            known = known.strip() or "no reason given"
        words = line.split()
        if len(words) not in (1, 2) or (len(words) == 2 and not words[1].isdigit()):
            raise SystemExit(f"{folder / 'tests.txt'}:{number}: cannot read '{line}'")
        seed = int(words[1]) if len(words) == 2 else 1
        tests.append(Test(build, words[0], seed, known))
    return tests


def run_limited(command, log_path, timeout, env=None):
    """Run a command in its own process group, log its output, kill it at the time limit. Returns the
    exit status (None on a time-out), whether it timed out, and the CPU seconds of it and its children."""
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True, env=env)
    start = time.time()
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            return process.returncode, False, usage.ru_utime + usage.ru_stime
        if time.time() - start > timeout:
            os.killpg(process.pid, signal.SIGKILL)
            _, status, usage = os.wait4(process.pid, 0)
            process.returncode = os.waitstatus_to_exitcode(status)
            return None, True, usage.ru_utime + usage.ru_stime
        time.sleep(min(0.2, 0.01 + (time.time() - start) / 20))


def compiler_environment():
    """Compile through ccache where it is installed, unless OBJCACHE says otherwise."""
    env = dict(os.environ)
    if "OBJCACHE" not in env and shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
    return env


def clear_other_objects(out, options):
    """Delete objects compiled with other make options, because make would keep them and a precompiled
    header of other options fails the build."""
    stamp = out / "make_options.txt"
    wanted = " ".join(options) + "\n"
    if stamp.is_file() and stamp.read_text() == wanted:
        return
    for pattern in ("*.o", "*.a", "*.gch"):
        for path in out.glob(pattern):
            path.unlink()
    stamp.write_text(wanted)


def build(name, folder, timeout, cores, coverage=False):
    out = BUILD / name
    out.mkdir(parents=True, exist_ok=True)
    options = make_options(name)
    clear_other_objects(out, options)
    command = [
        "verilator", "--binary", "--assert", "--timing", "-j", str(cores), "-Wno-fatal",
        "--top-module", "tb", "-f", str((folder / "files.f").relative_to(ROOT)),
        "+define+KGW_SIM", "--x-assign", "unique", "--x-initial", "unique",
        "--output-groups", str(OUTPUT_GROUPS),
        "--Mdir", str(out.relative_to(ROOT)), "-o", "Vtb",
    ]
    command += BUILD_OPTIONS.get(name, [])
    if coverage:
        command += COVERAGE_OPTIONS
    for option in options:
        command += ["-MAKEFLAGS", option]
    start = time.time()
    code, timed_out, cpu = run_limited(command, out / "build.log", timeout, compiler_environment())
    if timed_out:
        return False, f"build timed out after {timeout} s", time.time() - start, cpu
    if code != 0:
        return False, f"build failed, see {(out / 'build.log').relative_to(ROOT)}", time.time() - start, cpu
    return True, "", time.time() - start, cpu


def coverage_database(test):
    return COVERAGE / f"{test.build}.{test.name}.{test.seed}.dat"


def run(test, timeout, coverage=False):
    out = BUILD / test.build
    log_path = out / f"{test.name}_{test.seed}.log"
    command = [
        str(out / "Vtb"), f"+test={test.name}", f"+seed={test.seed}",
        "+verilator+rand+reset+2", f"+verilator+seed+{test.seed}",
    ]
    if coverage:
        database = coverage_database(test)
        database.parent.mkdir(parents=True, exist_ok=True)
        database.unlink(missing_ok=True)
        command.append(f"+verilator+coverage+file+{database}")
    start = time.time()
    code, timed_out, test.cpu = run_limited(command, log_path, timeout)
    test.seconds = time.time() - start
    lines = log_path.read_text(errors="replace").splitlines()
    if timed_out:
        test.reason = f"timed out after {timeout} s"
    elif code != 0:
        test.reason = f"exit status {code}"
    elif any("ERROR" in line or "%Error" in line for line in lines):
        test.reason = "error reported"
    elif not any(line.strip() == "TEST PASSED" for line in lines):
        test.reason = "no TEST PASSED line"
    else:
        test.passed = True
    if not test.passed:
        test.reason += f", see {log_path.relative_to(ROOT)}"
    return test


class Job:
    def __init__(self, expected, cores, function, args, order):
        self.expected = expected
        self.cores = cores
        self.function = function
        self.args = args
        self.order = order

    def __lt__(self, other):
        return (-self.expected, self.order) < (-other.expected, other.order)


class Scheduler:
    """Run jobs longest first, each holding its number of cores, never more cores than the machine has."""

    def __init__(self, jobs):
        self.jobs = jobs
        self.free = jobs
        self.waiting = []
        self.running = {}
        self.added = 0
        self.pool = concurrent.futures.ThreadPoolExecutor(max_workers=jobs)

    def add(self, expected, cores, function, *args):
        heapq.heappush(self.waiting, Job(expected, min(cores, self.jobs), function, args, self.added))
        self.added += 1

    def start(self):
        # The longest job waits for its cores rather than let shorter ones pass it
        while self.waiting and self.waiting[0].cores <= self.free:
            job = heapq.heappop(self.waiting)
            self.free -= job.cores
            self.running[self.pool.submit(job.function, *job.args)] = job

    def results(self):
        """Yield each finished job with its result; jobs added meanwhile join the queue."""
        self.start()
        while self.running:
            done, _ = concurrent.futures.wait(self.running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                job = self.running.pop(future)
                self.free += job.cores
                yield job, future.result()
            self.start()
        self.pool.shutdown()


def build_cores(name, builds, jobs):
    """The top-level build, which leads to the longest tests, gets the whole machine, and a unit build run
    alone half of it. Any other unit build holds one core, because one large file takes most of its time
    and a second core would stand idle."""
    if name == "top":
        return jobs
    if builds == 1:
        return max(1, jobs // 2)
    return 1


def read_times():
    """Seconds each test took in the last run that ran it."""
    try:
        return json.loads(TIMES.read_text())
    except (OSError, ValueError):
        return {}


def write_times(history, tests):
    for test in tests:
        if test.seconds > 0:
            history[test.label] = round(test.seconds, 1)
    TIMES.parent.mkdir(parents=True, exist_ok=True)
    TIMES.write_text(json.dumps(history, indent=1, sort_keys=True) + "\n")


def write_cpu(builds, tests):
    """CPU seconds of each build and test in the last run that ran it, for planning the CI run."""
    try:
        record = json.loads(CPU.read_text())
    except (OSError, ValueError):
        record = {}
    for name, seconds in builds.items():
        record[f"build {name}"] = seconds
    for test in tests:
        if test.cpu > 0:
            record[test.label] = round(test.cpu, 1)
    CPU.write_text(json.dumps(record, indent=1, sort_keys=True) + "\n")


def write_results(tests):
    """Outcome of each test in the last run that ran it, for the coverage report."""
    try:
        results = json.loads(RESULTS.read_text())
    except (OSError, ValueError):
        results = {}
    for test in tests:
        results[test.label] = "passed" if test.passed else ("known failure" if test.known else "failed")
    RESULTS.write_text(json.dumps(results, indent=1, sort_keys=True) + "\n")


def expected_seconds(test, history):
    if test.label in history:
        return history[test.label]
    return DEFAULT_SECONDS.get(test.build, UNIT_DEFAULT_SECONDS)


def report(test):
    if test.passed:
        status = "PASS"
    elif test.known:
        status = "KNOWN-FAIL"
    else:
        status = "FAIL"
    detail = f"  ({test.reason})" if test.reason else ""
    print(f"{status:10} {test.label:40} {test.seconds:7.1f} s {test.cpu:7.1f} s cpu{detail}", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", help="run only tests whose build/name contains this text")
    parser.add_argument("--test", action="append", help="run exactly this build/name (repeatable)")
    parser.add_argument("--seed", type=int, action="append", help="run only this seed of the selected tests (repeatable)")
    parser.add_argument("--list", action="store_true", help="list the tests and stop")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit per build and test, seconds")
    parser.add_argument("--coverage", action="store_true", help="build with coverage and write a database per test")
    args = parser.parse_args()

    builds = find_builds()
    tests = {name: read_tests(name, folder) for name, folder in builds.items()}
    if args.only:
        tests = {name: [t for t in group if args.only in f"{name}/{t.name}"] for name, group in tests.items()}
    if args.test:
        tests = {name: [t for t in group if f"{name}/{t.name}" in args.test] for name, group in tests.items()}
    if args.seed:
        tests = {name: [t for t in group if t.seed in args.seed] for name, group in tests.items()}
    tests = {name: group for name, group in tests.items() if group}
    everything = [t for group in tests.values() for t in group]

    if args.list:
        for test in everything:
            print(test.label + (f"  known: {test.known}" if test.known else ""))
        return 0
    if not everything:
        print("no tests selected")
        print("0 passed, 1 failed")
        return 1

    # Count only the cores this process may run on, so that a run held to some cores stays there
    jobs = len(os.sched_getaffinity(0)) or 1
    print(f"building {len(tests)} testbench(es), {len(everything)} test(s), {jobs} jobs", flush=True)
    history = read_times()
    scheduler = Scheduler(jobs)
    build_cpu = {}

    # Start the builds whose tests take longest first, each with its share of the cores
    for name in tests:
        expected = sum(expected_seconds(test, history) for test in tests[name])
        cores = build_cores(name, len(tests), jobs)
        scheduler.add(expected, cores, build, name, builds[name], args.timeout, cores, args.coverage)

    for job, result in scheduler.results():
        if isinstance(result, Test):
            report(result)
            continue
        name = job.args[0]
        ok, reason, seconds, cpu = result
        build_cpu[name] = round(cpu, 1)
        print(f"{'BUILT' if ok else 'BUILD-FAIL':10} {name:40} {seconds:7.1f} s {cpu:7.1f} s cpu"
              + ("" if ok else f"  ({reason})"), flush=True)
        for test in tests[name]:
            if ok:
                scheduler.add(expected_seconds(test, history), 1, run, test, args.timeout, args.coverage)
            else:
                # A broken build fails every test in it, known issue or not
                test.reason = reason
                test.known = None
                report(test)

    write_times(history, everything)
    write_results(everything)
    write_cpu(build_cpu, everything)
    known = [t for t in everything if t.known]
    for test in known:
        state = "passes now" if test.passed else "fails"
        print(f"known issue: {test.label} {state}: {test.known}")
    print(f"cpu: {sum(build_cpu.values()) + sum(t.cpu for t in everything):.1f} s in builds and tests")
    passed = sum(1 for t in everything if t.passed)
    failed = sum(1 for t in everything if not t.passed and not t.known)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
