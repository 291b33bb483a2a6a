#!/usr/bin/env python3
"""Build and run the tests listed in dv/tests.txt."""

import argparse
import fnmatch
import hashlib
import heapq
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "tests.txt")
REGRESS = os.path.join(ROOT, "dv", "regress.txt")
KNOWN = os.path.join(ROOT, "doc", "known_issues.rst")
BUILDS = ("default", "lean")
KINDS = ("sv", "cpp")
LEAN_DEFINE = "+define+KH_LEAN_BUILD"
PASS_LINE = "TEST PASSED"
DEFAULT_TIMEOUT = 300
BUILD_TIMEOUT = 2400
SIM_FLAGS = ["--timing", "--assert", "-Wno-fatal", "-x-assign", "unique", "-x-initial", "unique",
             "--timescale", "1ns/1ps"]
RUN_FLAGS = ["+verilator+rand+reset+2"]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
OPT_FLAGS = ["--MAKEFLAGS", "OPT_FAST=-O1", "--MAKEFLAGS", "OPT_SLOW=-O0", "--MAKEFLAGS", "OPT_GLOBAL=-O1"]
COVERAGE_FILE = "coverage.dat"
MANIFEST = "coverage_runs.json"
# The runs of the last call with --coverage, whole table or not, for coverage.py --partial
PARTIAL_MANIFEST = "coverage_last_runs.json"
TIMES = "times.json"
# Statuses whose time is not the run of the test
UNTIMED = ("MISSING", "BUILD_ERROR", "BUILD_TIMEOUT")


class TableError(Exception):
    pass


class Test:
    def __init__(self, name, kind, build, top, sources, build_args, run_args, timeout, seed, line):
        self.name = name
        self.kind = kind
        self.build = build
        self.top = top
        self.sources = sources
        self.build_args = build_args
        self.run_args = run_args
        self.timeout = timeout
        self.seed = seed
        self.line = line

    @property
    def label(self):
        return f"{self.name}[{self.build}]"


def parse_table(path):
    """Read the test table into a list of Test, one per test and build."""
    tests = []
    names = set()
    with open(path) as handle:
        lines = handle.readlines()
    for number, raw in enumerate(lines, 1):
        text = raw.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split()
        if len(fields) < 5:
            raise TableError(f"{path}:{number}: expected at least 5 columns, got {len(fields)}")
        name, kind, builds, top, sources = fields[:5]
        if not re.fullmatch(r"[A-Za-z0-9_]+", name):
            raise TableError(f"{path}:{number}: bad test name '{name}'")
        if name in names:
            raise TableError(f"{path}:{number}: test '{name}' is listed twice")
        names.add(name)
        if kind not in KINDS:
            raise TableError(f"{path}:{number}: kind must be one of {', '.join(KINDS)}")
        build_list = builds.split(",")
        for build in build_list:
            if build not in BUILDS:
                raise TableError(f"{path}:{number}: unknown build '{build}'")
        build_args, run_args = [], []
        timeout, seed = DEFAULT_TIMEOUT, 1
        for option in fields[5:]:
            if option.startswith("timeout="):
                timeout = int(option.split("=", 1)[1])
            elif option.startswith("seed="):
                seed = int(option.split("=", 1)[1])
            elif option.startswith("build:"):
                build_args.append(option[len("build:"):])
            elif option.startswith("run:"):
                run_args.append(option[len("run:"):])
            elif option.startswith(("+define+", "+incdir+", "-D", "-G", "-I")):
                build_args.append(option)
            elif option.startswith("+"):
                run_args.append(option)
            else:
                raise TableError(f"{path}:{number}: option '{option}' is not understood")
        for build in build_list:
            tests.append(Test(name, kind, build, top, sources.split(","), build_args, run_args,
                              timeout, seed, number))
    return tests


def parse_known(path):
    """Read the first two columns of the simple table in the known-issues page."""
    known = {}
    if not os.path.isfile(path):
        raise TableError(f"{path} is missing")
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle]
    borders = [i for i, line in enumerate(lines) if re.fullmatch(r"=+( +=+)+ *", line)]
    if len(borders) < 3:
        raise TableError(f"{path}: no simple table with a header and a closing border")
    starts = [m.start() for m in re.finditer(r"=+", lines[borders[0]])]
    last = None
    for line in lines[borders[1] + 1:borders[2]]:
        if not line.strip():
            continue
        name = line[:starts[1]].strip()
        reason = line[starts[1]:].strip()
        if name:
            known[name] = reason
            last = name
        elif last is not None:
            known[last] = (known[last] + " " + reason).strip()
    return known


def expand_sources(test, rtl_dir):
    """Turn the sources column into Verilator arguments and check that every item exists."""
    args, missing = [], []
    for item in test.sources:
        if rtl_dir and (item == "rtl" or item.startswith("rtl/")):
            path = os.path.join(rtl_dir, item[len("rtl"):].lstrip("/"))
        else:
            path = os.path.join(ROOT, item)
        if os.path.isdir(path):
            files = sorted(os.listdir(path))
            packages = [f for f in files if f.endswith("_pkg.sv")]
            others = [f for f in files if f.endswith((".sv", ".cpp")) and f not in packages]
            for name in packages + others:
                args.append(os.path.join(path, name))
        elif item.endswith(".f") and os.path.isfile(path):
            args += ["-F", path]
        elif os.path.isfile(path):
            args.append(path)
        else:
            missing.append(item)
    return args, missing


class Builder:
    """Build each distinct configuration once, whatever number of tests share it."""

    def __init__(self, build_dir, rtl_dir, build_jobs, coverage):
        self.build_dir = build_dir
        self.rtl_dir = rtl_dir
        self.build_jobs = build_jobs
        self.coverage = coverage
        self.lock = threading.Lock()
        self.results = {}

    def key(self, test):
        text = "\0".join([test.kind, test.build, test.top, *test.sources, *test.build_args,
                          self.rtl_dir or "", "coverage" if self.coverage else ""])
        return f"{test.top}-{test.build}-{hashlib.sha1(text.encode()).hexdigest()[:10]}"

    def get(self, test):
        key = self.key(test)
        with self.lock:
            entry = self.results.get(key)
            if entry is None:
                entry = {"event": threading.Event(), "result": None}
                self.results[key] = entry
                owner = True
            else:
                owner = False
        if owner:
            entry["result"] = self.run_build(test, key)
            entry["event"].set()
        else:
            entry["event"].wait()
        return entry["result"]

    def run_build(self, test, key):
        """Return (binary or None, status, log path)."""
        out = os.path.join(self.build_dir, "obj", key)
        os.makedirs(out, exist_ok=True)
        log_path = os.path.join(out, "build.log")
        sources, missing = expand_sources(test, self.rtl_dir)
        if missing:
            with open(log_path, "w") as log:
                log.write("missing sources: " + " ".join(missing) + "\n")
            return None, "MISSING", log_path
        binary = os.path.join(out, "V" + test.top)
        command = ["verilator", *SIM_FLAGS, *(COVERAGE_FLAGS if self.coverage else []),
                   "--build-jobs", str(self.build_jobs),
                   *OPT_FLAGS,
                   "-Mdir", out, "--top-module", test.top, "-o", "V" + test.top]
        if shutil.which("ccache"):
            command += ["--MAKEFLAGS", "OBJCACHE=ccache"]
        if test.kind == "sv":
            command.append("--binary")
        else:
            command += ["--cc", "--exe", "--build"]
        if test.build == "lean":
            command.append(LEAN_DEFINE)
        command += [arg.replace("{root}", ROOT) for arg in test.build_args]
        command += sources
        with open(log_path, "w") as log:
            log.write(" ".join(command) + "\n")
            log.flush()
            process = subprocess.Popen(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True)
            try:
                process.wait(timeout=BUILD_TIMEOUT)
            except subprocess.TimeoutExpired:
                # Stop the compilers of the build as well
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                log.write(f"\nbuild stopped after {BUILD_TIMEOUT} s\n")
                return None, "BUILD_TIMEOUT", log_path
        if process.returncode != 0 or not os.path.isfile(binary):
            return None, "BUILD_ERROR", log_path
        return binary, "BUILT", log_path


def run_test(test, builder, build_dir):
    """Return (status, seconds, log path) for one test in one build."""
    start = time.time()
    binary, status, build_log = builder.get(test)
    if binary is None:
        return status, time.time() - start, build_log
    out = os.path.join(build_dir, "runs", test.label.replace("[", "_").replace("]", ""))
    os.makedirs(out, exist_ok=True)
    log_path = os.path.join(out, "run.log")
    command = [binary, *RUN_FLAGS, f"+verilator+seed+{test.seed}", *test.run_args]
    if builder.coverage:
        coverage_path = os.path.join(out, COVERAGE_FILE)
        if os.path.exists(coverage_path):
            os.remove(coverage_path)
        command.append(f"+verilator+coverage+file+{coverage_path}")
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, start_new_session=True, text=True,
                                   errors="replace")
        try:
            output, _ = process.communicate(timeout=test.timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            output, _ = process.communicate()
            log.write(output)
            log.write(f"\nrun stopped after {test.timeout} s\n")
            return "TIMEOUT", time.time() - start, log_path
        log.write(output)
    if process.returncode < 0:
        return "CRASH", time.time() - start, log_path
    if process.returncode != 0:
        return "FAIL", time.time() - start, log_path
    if not any(line.strip() == PASS_LINE for line in output.splitlines()):
        return "NO_PASS_LINE", time.time() - start, log_path
    return "PASS", time.time() - start, log_path


class Scheduler:
    """A pool of workers that always takes the task of lowest rank first."""

    def __init__(self, jobs):
        self.jobs = max(1, jobs)
        self.heap = []
        self.count = 0
        self.open = 0
        self.cond = threading.Condition()

    def push(self, rank, task):
        with self.cond:
            heapq.heappush(self.heap, (rank, self.count, task))
            self.count += 1
            self.open += 1
            self.cond.notify()

    def worker(self):
        while True:
            with self.cond:
                while not self.heap and self.open:
                    self.cond.wait()
                if not self.heap:
                    return
                _, _, task = heapq.heappop(self.heap)
            try:
                task()
            finally:
                with self.cond:
                    self.open -= 1
                    self.cond.notify_all()

    def run(self):
        threads = [threading.Thread(target=self.worker) for _ in range(self.jobs)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()


def schedule(tests, builder, build_dir, jobs, report, length):
    """Build every configuration, largest first, and run each test as soon as its build is done.

    A test that is ready goes ahead of a build that has not started, and the longest tests go first, so that a
    long top-level test does not begin at the end. A test's length is its time in the last run that timed it, or
    its time-out when no run has.
    """
    groups = {}
    for test in tests:
        groups.setdefault(builder.key(test), []).append(test)
    pool = Scheduler(jobs)
    lock = threading.Lock()

    def run_one(test):
        try:
            status, seconds, log_path = run_test(test, builder, build_dir)
        except Exception as error:  # a runner fault counts against the test
            status, seconds, log_path = f"ERROR ({error})", 0.0, "-"
        with lock:
            report(test, status, seconds, log_path)

    def build_group(members):
        start = time.time()
        try:
            binary, status, log_path = builder.get(members[0])
        except Exception as error:
            binary, status, log_path = None, f"ERROR ({error})", "-"
        if binary is None:
            with lock:
                for test in members:
                    report(test, status, time.time() - start, log_path)
            return
        with lock:
            print(f"run_tests: built {os.path.basename(os.path.dirname(binary))} in "
                  f"{time.time() - start:.0f} s", flush=True)
        for test in members:
            pool.push((0, -length(test)), lambda test=test: run_one(test))

    for members in groups.values():
        weight = sum(length(t) for t in members) * (4 if members[0].kind == "cpp" else 1)
        pool.push((1, -weight), lambda members=members: build_group(members))
    pool.run()


def read_times(build_dir):
    """Seconds of each test in the last run that timed it, by label, apart for coverage runs."""
    path = os.path.join(build_dir, TIMES)
    try:
        with open(path) as handle:
            times = json.load(handle)
    except (OSError, ValueError):
        return {"coverage": {}, "plain": {}}
    if not isinstance(times, dict):
        return {"coverage": {}, "plain": {}}
    return {kind: dict(times.get(kind, {})) for kind in ("coverage", "plain")}


def write_times(build_dir, times):
    path = os.path.join(build_dir, TIMES)
    os.makedirs(build_dir, exist_ok=True)
    with open(path + ".new", "w") as handle:
        json.dump(times, handle, indent=1, sort_keys=True)
    os.replace(path + ".new", path)


def source_digest():
    """Hash the files that decide a test result, to tell whether coverage data is current."""
    digest = hashlib.sha1()
    for folder in ("rtl", "dv"):
        for base, dirs, files in os.walk(os.path.join(ROOT, folder)):
            # Python's byte-code caches appear once make coverage imports this script
            dirs[:] = sorted(d for d in dirs if d != "__pycache__")
            for name in sorted(files):
                if name.endswith(".pyc"):
                    continue
                path = os.path.join(base, name)
                digest.update(os.path.relpath(path, ROOT).encode() + b"\0")
                with open(path, "rb") as handle:
                    digest.update(handle.read())
    return digest.hexdigest()


def whole_table(args):
    return not args.patterns and not args.build and not args.rtl_dir and os.path.abspath(args.table) == TABLE


def write_manifest(build_dir, digest, tests, results, name=MANIFEST, whole=True):
    """List the coverage file of every run, for make coverage to merge."""
    runs = {}
    for test in tests:
        status, _, log_path = results[test.label]
        path = os.path.join(os.path.dirname(log_path), COVERAGE_FILE) if log_path != "-" else ""
        runs[test.label] = {"build": test.build, "status": status,
                            "coverage": path if path and os.path.isfile(path) else ""}
    manifest = {"digest": digest, "whole_table": whole, "runs": runs}
    with open(os.path.join(build_dir, name), "w") as handle:
        json.dump(manifest, handle, indent=1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("patterns", nargs="*", help="test names or glob patterns (default: all)")
    parser.add_argument("--build", choices=BUILDS, help="run only this build")
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build"),
                        help="output folder (default: build)")
    parser.add_argument("--rtl-dir", help="use this folder in place of rtl/ in every source list")
    parser.add_argument("--results", help="write one line per test here: label, status, seconds")
    parser.add_argument("--list", action="store_true", help="list the tests and stop")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and branch coverage and keep each run's coverage file")
    parser.add_argument("--table", default=TABLE, help="test table (default: dv/tests.txt)")
    parser.add_argument("--known", default=KNOWN,
                        help="known-issues page (default: doc/known_issues.rst)")
    args = parser.parse_args()

    jobs = int(os.environ.get("KH_TEST_JOBS", "4"))
    build_jobs = int(os.environ.get("KH_BUILD_JOBS", "2"))
    build_dir = os.path.abspath(os.path.join(args.build_dir, "tests"))
    rtl_dir = os.path.abspath(args.rtl_dir) if args.rtl_dir else None
    os.environ.setdefault("CCACHE_DIR", os.path.join(build_dir, "ccache"))

    # Read the tables
    try:
        all_tests = parse_table(args.table)
        known = parse_known(args.known)
    except (TableError, OSError, ValueError) as error:
        print(f"run_tests: {error}")
        print("0 passed, 1 failed")
        return 1
    # Keep each test in exactly one of the CI and regression tables
    try:
        tables = [os.path.abspath(path) for path in (TABLE, REGRESS)]
        if os.path.abspath(args.table) in tables:
            names = [{t.name for t in parse_table(path)} for path in tables]
            shared = sorted(names[0] & names[1])
            if shared:
                raise TableError(f"tests in both dv/tests.txt and dv/regress.txt: {' '.join(shared)}")
    except (TableError, OSError, ValueError) as error:
        print(f"run_tests: {error}")
        print("0 passed, 1 failed")
        return 1
    tests = all_tests
    if args.patterns:
        tests = [t for t in tests
                 if any(t.label == p or fnmatch.fnmatch(t.name, p) or fnmatch.fnmatch(t.label, p)
                        for p in args.patterns)]
        if not tests:
            print(f"run_tests: no test matches {' '.join(args.patterns)}")
            print("0 passed, 1 failed")
            return 1
    if args.build:
        tests = [t for t in tests if t.build == args.build]
    if args.list:
        for test in tests:
            print(f"{test.label:40s} {test.kind:4s} {test.top}")
        return 0
    for tool in ("verilator", "make", "g++"):
        if shutil.which(tool) is None:
            print(f"run_tests: {tool} is not on PATH")
            print(f"0 passed, {len(tests)} failed")
            return 1

    # Known issues that name no registered test
    all_names = {t.name for t in all_tests} | {t.label for t in all_tests}
    for name in sorted(known):
        if name not in all_names:
            print(f"run_tests: note: known issue '{name}' is not a registered test")

    def is_known(test):
        return test.name in known or test.label in known

    # Run
    print(f"run_tests: {len(tests)} tests, {jobs} at a time, output in {build_dir}"
          f"{', with coverage' if args.coverage else ''}", flush=True)
    digest = source_digest() if args.coverage else None
    builder = Builder(build_dir, rtl_dir, build_jobs, args.coverage)
    results = {}
    done = 0
    times = read_times(build_dir)
    kind = "coverage" if args.coverage else "plain"

    def length(test):
        return times[kind].get(test.label, test.timeout)

    def report(test, status, seconds, log_path):
        nonlocal done
        results[test.label] = (status, seconds, log_path)
        done += 1
        note = " (known issue)" if is_known(test) else ""
        print(f"[{done:3d}/{len(tests)}] {status:13s} {test.label:40s} {seconds:7.1f} s{note}", flush=True)
        if status != "PASS":
            print(f"          log: {os.path.relpath(log_path, ROOT)}")

    schedule(tests, builder, build_dir, jobs, report, length)
    for test in tests:
        status, seconds, _ = results[test.label]
        if status not in UNTIMED and not status.startswith("ERROR"):
            times[kind][test.label] = round(seconds, 1)
    write_times(build_dir, times)
    if args.coverage and whole_table(args):
        write_manifest(build_dir, digest, tests, results)
    if args.coverage and not args.rtl_dir:
        write_manifest(build_dir, digest, tests, results, PARTIAL_MANIFEST, whole_table(args))

    # Summary
    passed = failed = 0
    known_failing, known_passing = [], []
    for test in tests:
        status = results[test.label][0]
        if is_known(test):
            (known_passing if status == "PASS" else known_failing).append(test.label)
        elif status == "PASS":
            passed += 1
        else:
            failed += 1
    if args.results:
        with open(args.results, "w") as handle:
            for test in tests:
                status, seconds, log_path = results[test.label]
                handle.write(f"{test.label}\t{status}\t{seconds:.1f}\t{log_path}\n")
    for label in known_passing:
        print(f"run_tests: KNOWN ISSUE NOW PASSES: {label}; remove it from doc/known_issues.rst")
    for test in tests:
        status = results[test.label][0]
        if status != "PASS" and not is_known(test):
            print(f"run_tests: FAILED {test.label}: {status}")
    print(f"{len(known_failing) + len(known_passing)} known issues "
          f"({len(known_failing)} failing, {len(known_passing)} now passing)")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
