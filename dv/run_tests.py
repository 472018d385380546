#!/usr/bin/env python3
# =============================================================================
# run_tests.py : build Verilator testbenches and run the test list
# =============================================================================
"""Build each testbench once, run the listed tests in parallel and report.

Benches are defined in dv/tests/benches and tests in dv/tests/tests.list.
A test passes when the simulation exits with status 0, prints exactly one
line "TEST PASSED <name>" and reports no error or failed assertion.
"""

import argparse
import concurrent.futures
import contextlib
import os
import re
import select
import shlex
import shutil
import subprocess
import sys
import threading
import time
import zlib
from pathlib import Path

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert",
    "--x-assign", "unique", "--x-initial", "unique",
    "--timescale", "1ns/1ps", "--output-groups", "0",
    "-MAKEFLAGS", "OPT_FAST=-O2", "-MAKEFLAGS", "OPT_GLOBAL=-O2",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage/coverage.vlt"]
FAILURE_PATTERN = re.compile(r"%Error|%Fatal|Assertion failed|\bERROR\b|TEST FAILED")
DEFAULT_TIMEOUT_S = 600


# -----------------------------------------------------------------------------
# Lists
# -----------------------------------------------------------------------------
def read_lines(path):
    """Yield (line number, fields) for each non-blank line, comments removed."""
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = shlex.split(line.split("#", 1)[0])
        if fields:
            yield number, fields


def read_benches(path):
    benches = {}
    for number, fields in read_lines(path):
        if len(fields) < 3:
            sys.exit(f"{path}:{number}: expected: name top file-list [verilator flags]")
        name, top, file_list, *flags = fields
        benches[name] = {"top": top, "file_list": file_list, "flags": flags}
    return benches


def read_tests(path, benches, tests):
    """Append the tests of one list to those already read."""
    tests = list(tests)
    for number, fields in read_lines(path):
        if len(fields) < 3:
            sys.exit(f"{path}:{number}: expected: name bench [+plusargs] cycles [known]")
        name, bench, *rest = fields
        test = {"name": name, "bench": bench, "plusargs": [], "cycles": None, "known": False}
        for field in rest:
            if field.startswith("+"):
                test["plusargs"].append(field)
            elif field.isdigit():
                test["cycles"] = int(field)
            elif field == "known":
                test["known"] = True
            else:
                sys.exit(f"{path}:{number}: unexpected field {field!r}")
        if test["cycles"] is None:
            sys.exit(f"{path}:{number}: test {name} has no cycle budget")
        if bench not in benches:
            sys.exit(f"{path}:{number}: unknown bench {bench}")
        if any(other["name"] == name for other in tests):
            sys.exit(f"{path}:{number}: duplicate test {name}")
        tests.append(test)
    return tests


# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
def cache_flags():
    """Compile through ccache when it is installed."""
    return ["-MAKEFLAGS", "OBJCACHE=ccache"] if shutil.which("ccache") else []


def thread_setup():
    """Keep the model's NumPy to one thread.

    The matrix products of the scripts that a simulation starts are short
    next to the simulation, and idle BLAS threads spin on the cores that
    the other simulations need.
    """
    for name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
        os.environ.setdefault(name, "1")


def cache_setup(root):
    """Keep the compiler cache under build/, because CI runs without a home.

    Paths below the base folder are hashed relative to it, so the copies
    that the mutant runs build share the entries of the main build.
    """
    os.environ.setdefault("CCACHE_DIR", str(root / "build/ccache"))
    os.environ.setdefault("CCACHE_BASEDIR", str(root))
    os.environ.setdefault("CCACHE_NOHASHDIR", "1")
    os.environ.setdefault("CCACHE_MAXSIZE", "5G")


class Jobserver:
    """Job slots shared by every compiler and simulation of the run.

    The pipe is a GNU make jobserver. The make that Verilator starts for a
    bench runs its first compiler job without a slot and takes slots for
    more, and each simulation holds one, so the compilers of the benches
    being built share the cores with the simulations.
    """

    def __init__(self, slots):
        self.read_fd, self.write_fd = os.pipe()
        os.write(self.write_fd, b"+" * slots)
        self.fds = (self.read_fd, self.write_fd)

    def environment(self):
        environment = dict(os.environ)
        environment["MAKEFLAGS"] = f"-j --jobserver-auth={self.read_fd},{self.write_fd}"
        return environment

    @contextlib.contextmanager
    def slot(self):
        # make turns the pipe non-blocking, so wait for a token and retry
        # when another process takes it first
        while True:
            select.select([self.read_fd], [], [])
            try:
                token = os.read(self.read_fd, 1)
                break
            except BlockingIOError:
                continue
        try:
            yield
        finally:
            os.write(self.write_fd, token)


class SimulationGate:
    """Keeps half the slots for the compilers while benches are being built.

    Simulations of the benches built first would otherwise take every slot,
    and the make of the largest bench would run one compiler job at a time.
    """

    def __init__(self, jobs):
        self.jobs = jobs
        self.running = 0
        self.building = True
        self.condition = threading.Condition()

    def limit(self):
        return max(1, self.jobs // 2) if self.building else self.jobs

    @contextlib.contextmanager
    def permit(self):
        with self.condition:
            while self.running >= self.limit():
                self.condition.wait()
            self.running += 1
        try:
            yield
        finally:
            with self.condition:
                self.running -= 1
                self.condition.notify_all()

    def builds_done(self):
        with self.condition:
            self.building = False
            self.condition.notify_all()


def build_bench(root, build_dir, name, bench, jobserver, coverage=False):
    """Verilate and compile one bench. Returns (binary or None, message)."""
    out_dir = build_dir / name
    out_dir.mkdir(parents=True, exist_ok=True)
    binary = out_dir / f"V{bench['top']}"
    log_path = out_dir / "build.log"
    command = ["verilator", *VERILATOR_FLAGS, *(COVERAGE_FLAGS if coverage else []),
               *cache_flags(), *bench["flags"],
               "--top-module", bench["top"], "--Mdir", str(out_dir),
               "-o", binary.name, "-F", bench["file_list"]]

    # Skip the build when the command and every source are unchanged
    stamp = out_dir / "command.txt"
    depend = out_dir / f"V{bench['top']}__ver.d"
    if binary.exists() and stamp.exists() and depend.exists():
        if stamp.read_text() == " ".join(command):
            sources = [root / source for source in
                       depend.read_text().replace("\\\n", " ").split(":", 1)[-1].split()]
            newest = max((os.path.getmtime(source) for source in sources if os.path.exists(source)),
                         default=0)
            if all(os.path.exists(source) for source in sources) and newest < binary.stat().st_mtime:
                return binary, "up to date"

    started = time.monotonic()
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        result = subprocess.run(command, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                env=jobserver.environment(), pass_fds=jobserver.fds)
    if result.returncode != 0 or not binary.exists():
        tail = log_path.read_text().splitlines()[-15:]
        return None, "build failed, see " + str(log_path) + "\n    " + "\n    ".join(tail)
    stamp.write_text(" ".join(command))
    return binary, f"built in {time.monotonic() - started:.0f} s"


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------
def default_seed(name):
    return zlib.crc32(name.encode()) % 1000000 + 1


def run_test(root, log_dir, binary, test, timeout_s, jobserver, gate, coverage_dir=None):
    """Run one test. Returns (status, detail) with status pass, fail or timeout."""
    plusargs = list(test["plusargs"])
    if coverage_dir:
        plusargs.append(f"+verilator+coverage+file+{coverage_dir / (test['name'] + '.dat')}")
    if not any(arg.startswith("+verilator+seed+") for arg in plusargs):
        plusargs.append(f"+verilator+seed+{default_seed(test['name'])}")
    command = [str(binary), f"+test={test['name']}", f"+max_cycles={test['cycles']}",
               "+verilator+rand+reset+2", *plusargs]
    log_path = log_dir / f"{test['name']}.log"
    with gate.permit(), jobserver.slot(), open(log_path, "w") as log:
        started = time.monotonic()
        log.write(" ".join(command) + "\n")
        log.flush()
        try:
            result = subprocess.run(command, cwd=root, stdout=log, stderr=subprocess.STDOUT,
                                    timeout=timeout_s)
            returncode = result.returncode
        except subprocess.TimeoutExpired:
            returncode = None
    elapsed = time.monotonic() - started
    output = log_path.read_text(errors="replace").splitlines()[1:]
    seed = next(arg for arg in plusargs if arg.startswith("+verilator+seed+")).rsplit("+", 1)[1]
    detail = f"{elapsed:.1f} s, seed {seed}"

    if returncode is None:
        return "timeout", f"wall-clock limit of {timeout_s} s ({detail}), log {log_path}"
    passed_lines = [line for line in output if line.strip().startswith("TEST PASSED")]
    failures = [line.strip() for line in output if FAILURE_PATTERN.search(line)]
    if failures:
        return "fail", f"{failures[0]} ({detail}), log {log_path}"
    if returncode != 0:
        return "fail", f"exit status {returncode} ({detail}), log {log_path}"
    if passed_lines != [f"TEST PASSED {test['name']}"]:
        return "fail", f"{len(passed_lines)} pass lines for this name ({detail}), log {log_path}"
    return "pass", detail


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", type=Path, default=Path(__file__).resolve().parent.parent,
                        help="repository root")
    parser.add_argument("--list", type=Path, action="append",
                        help="test list, may be repeated (default every dv/tests/*.list)")
    parser.add_argument("--benches", type=Path, help="bench list (default dv/tests/benches)")
    parser.add_argument("--build-dir", type=Path, help="build folder (default build/tests)")
    parser.add_argument("--tests", default="", help="comma-separated subset of test names")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "0")),
                        help="parallel simulations (default nproc, at most 8)")
    parser.add_argument("--timeout", type=int, default=DEFAULT_TIMEOUT_S,
                        help="wall-clock limit per test in seconds")
    parser.add_argument("--results", type=Path, help="write name and status per test to this file")
    parser.add_argument("--coverage", action="store_true",
                        default=os.environ.get("MNM_COVERAGE", "") not in ("", "0"),
                        help="build with line and cover-point coverage, one data file per test "
                             "in <build-dir>/coverage (default from MNM_COVERAGE)")
    args = parser.parse_args()

    root = args.root.resolve()
    list_paths = [path if path.is_absolute() else Path.cwd() / path
                  for path in args.list or sorted((root / "dv/tests").glob("*.list"))]
    benches_path = args.benches or root / "dv/tests/benches"
    build_dir = (args.build_dir or root / "build/tests").resolve()
    log_dir = build_dir / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    coverage_dir = build_dir / "coverage" if args.coverage else None
    if coverage_dir:
        coverage_dir.mkdir(exist_ok=True)
    jobs = args.jobs if args.jobs > 0 else min(8, os.cpu_count() or 1)
    cache_setup(root)
    thread_setup()

    benches = read_benches(benches_path)
    tests = []
    for list_path in list_paths:
        tests = read_tests(list_path, benches, tests)
    if args.tests:
        wanted = [name.strip() for name in args.tests.split(",") if name.strip()]
        unknown = [name for name in wanted if name not in {test["name"] for test in tests}]
        if unknown:
            sys.exit("unknown tests: " + ", ".join(unknown))
        tests = [test for test in tests if test["name"] in wanted]
    if not tests:
        print("0 passed, 0 failed")
        sys.exit("no tests selected")

    # Builds start with the bench whose tests take longest, half the job
    # count at a time, and each bench's tests start as soon as it is built,
    # longest first. A build holds no slot, because Verilator and the first
    # compiler job of its make run in the one slot that a make has of its
    # own. Too many builds at once would leave each make that slot alone.
    needed = sorted({test["bench"] for test in tests},
                    key=lambda name: -sum(test["cycles"] for test in tests if test["bench"] == name))
    build_slots = max(1, jobs // 2)
    jobserver = Jobserver(jobs)
    gate = SimulationGate(jobs)
    binaries = {}
    results = {}
    started = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=build_slots) as build_pool:
        builds = {}
        runs = {}
        pending = set()

        def start_tests(name):
            for test in sorted((test for test in tests if test["bench"] == name), key=lambda test: -test["cycles"]):
                if binaries[name] is None:
                    results[test["name"]] = ("build_error", f"bench {name} did not build")
                    print(f"FAIL {test['name']}: bench {name} did not build", flush=True)
                    continue
                future = pool.submit(run_test, root, log_dir, binaries[name], test, args.timeout, jobserver,
                                     gate, coverage_dir)
                runs[future] = test
                pending.add(future)

        def start_build(name):
            future = build_pool.submit(build_bench, root, build_dir, name, benches[name], jobserver, args.coverage)
            builds[future] = name
            pending.add(future)

        waiting = list(needed)
        while waiting and len(builds) < build_slots:
            start_build(waiting.pop(0))
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                pending.discard(future)
                if future in builds:
                    name = builds[future]
                    binaries[name], message = future.result()
                    print(f"bench {name}: {message}", flush=True)
                    if waiting:
                        start_build(waiting.pop(0))
                    elif not any(other in pending for other in builds):
                        gate.builds_done()
                    start_tests(name)
                    continue
                test = runs[future]
                results[test["name"]] = future.result()
                status, detail = results[test["name"]]
                label = "PASS" if status == "pass" else "FAIL"
                print(f"{label} {test['name']} ({detail})" if status == "pass"
                      else f"{label} {test['name']}: {detail}", flush=True)

    # Summary
    passed = failed = 0
    for test in tests:
        status, _ = results[test["name"]]
        if status == "pass":
            passed += 1
            if test["known"]:
                print(f"known issue now passes: {test['name']}")
        elif test["known"]:
            print(f"known issue: {test['name']}")
        else:
            failed += 1
    if args.results:
        # A listed known failure is written as such, so the coverage report
        # does not count it as a new failure
        args.results.write_text("".join(
            f"{test['name']}\t{'known' if test['known'] and results[test['name']][0] != 'pass' else results[test['name']][0]}\n"
            for test in tests))
    print(f"{passed} passed, {failed} failed in {time.monotonic() - started:.0f} s with {jobs} jobs")
    build_failed = any(binaries[name] is None for name in needed)
    sys.exit(1 if failed or build_failed else 0)


if __name__ == "__main__":
    main()
