#!/usr/bin/env python3
"""Run the SymbiYosys proofs and the mutant equivalence checks in parallel."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv"))

from run_tests import TableError, parse_known  # noqa: E402

KNOWN = os.path.join(ROOT, "doc", "known_issues.rst")
EQY_ROWS = os.path.join(ROOT, "dv", "mutants", "eqy.txt")
LABEL = re.compile(r"^\s*(\w+)\s*:\s*assert\s*\(", re.M)
FAILED = re.compile(r"failed assertion \S+?\.(\w+) at")


class Job:
    """One sby task or one eqy run."""

    def __init__(self, name, kind, config, task=None):
        self.name = name
        self.kind = kind
        self.config = config
        self.task = task
        self.mode = "prove"
        self.depth = None
        self.engine = ""
        self.properties = []
        self.status = "ERROR"
        self.detail = ""
        self.seconds = 0.0
        self.verdict = None


def read_sby(path):
    """Return the tasks, options, engine line and files of one .sby file."""
    sections = {}
    current = None
    with open(path) as handle:
        for line in handle:
            line = line.rstrip("\n")
            match = re.fullmatch(r"\[(\w+)\]", line.strip())
            if match:
                current = match.group(1)
                sections[current] = []
            elif current is not None and line.strip():
                sections[current].append(line.strip())
    return sections


def task_lines(lines, task):
    """Keep the lines of a section that apply to one task."""
    kept = []
    for line in lines:
        match = re.match(r"^(\w+):\s*(.*)$", line)
        if match and not re.match(r"^\w+:\s*\S*=", line):
            if match.group(1) == task:
                kept.append(match.group(2))
        else:
            kept.append(line)
    return kept


def sby_jobs(path):
    """List one job per task of a .sby file, with its properties."""
    sections = read_sby(path)
    base = os.path.splitext(os.path.basename(path))[0]
    tasks = sections.get("tasks", [""])
    jobs = []
    for task in tasks:
        job = Job(f"{base}_{task}" if task and task != "prove" else base, "sby", path, task or None)
        for line in task_lines(sections.get("options", []), task):
            key, _, value = line.partition(" ")
            if key == "mode":
                job.mode = value.strip()
            elif key == "depth":
                job.depth = int(value)
        job.engine = " ".join(task_lines(sections.get("engines", []), task))
        for name in task_lines(sections.get("files", []), task):
            source = os.path.normpath(os.path.join(HERE, name))
            with open(source) as handle:
                text = handle.read()
            for label in LABEL.findall(text):
                if label not in job.properties:
                    job.properties.append(label)
        if not job.properties:
            raise TableError(f"{path}: task '{task}' has no labelled assertion")
        jobs.append(job)
    return jobs


def run_sby(job, out, timeout):
    """Run one sby task and read its status."""
    workdir = os.path.join(out, job.name)
    if os.path.isdir(workdir):
        shutil.rmtree(workdir)
    command = ["sby", "-f", os.path.basename(job.config)]
    if job.task:
        command.append(job.task)
    command += ["-d", workdir]
    log = os.path.join(out, f"{job.name}.log")
    start = time.monotonic()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(command, cwd=HERE, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        code = result.returncode
    except subprocess.TimeoutExpired:
        job.seconds = time.monotonic() - start
        job.status = "TIMEOUT"
        job.detail = f"no answer within {timeout} s"
        return job
    except OSError as error:
        job.status = "ERROR"
        job.detail = str(error)
        return job
    job.seconds = time.monotonic() - start
    with open(log) as handle:
        text = handle.read()
    match = re.search(r"DONE \((\w+), rc=\d+\)", text)
    status = match.group(1) if match else "ERROR"
    if status == "PASS" and code != 0:
        status = "ERROR"
    job.status = status
    if status == "FAIL":
        failed = sorted(set(FAILED.findall(text)))
        job.detail = "failed: " + ", ".join(failed) if failed else "failed"
        traces = re.findall(r"counterexample trace(?: \[\w+\])?: (\S+)", text)
        if traces:
            job.detail += f" (trace {traces[0]})"
    elif status != "PASS":
        # abc bmc3 finds the failure, and yosys-witness may then fail on the trace
        frame = re.search(r"was asserted in frame (\d+)", text)
        if frame:
            job.status = "FAIL"
            job.detail = (f"an assertion fails at step {frame.group(1)}; rerun the task with "
                          f"smtbmc for a trace, see {log}")
        else:
            job.detail = f"see {log}"
    return job


def run_eqy(job, out, timeout):
    """Run one mutant equivalence script and read its verdict."""
    log = os.path.join(out, f"{job.name}.log")
    start = time.monotonic()
    try:
        with open(log, "w") as handle:
            result = subprocess.run(["bash", os.path.join("dv", "mutants", "eqy_row.sh"), job.config,
                                     os.path.join(out, job.name)], cwd=ROOT,
                                    stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        job.seconds = time.monotonic() - start
        job.status = "TIMEOUT"
        job.detail = f"no answer within {timeout} s"
        return job
    job.seconds = time.monotonic() - start
    with open(log) as handle:
        text = handle.read()
    verdict = re.findall(r"^equivalence: (EQUIVALENT|DIFFERENT)\b", text, re.M)
    judged = re.findall(r"^eqy: (PASS|FAIL), (.*)$", text, re.M)
    job.verdict = verdict[0] if len(verdict) == 1 else None
    if result.returncode == 0 and job.verdict and judged and judged[-1][0] == "PASS":
        job.status = "PASS"
        job.detail = judged[-1][1]
    elif judged and judged[-1][0] == "FAIL":
        job.status = "FAIL"
        job.detail = judged[-1][1]
    else:
        job.status = "ERROR"
        job.detail = f"see {log}"
    return job


def result_text(job):
    if job.status == "PASS":
        if job.kind == "eqy":
            return "equivalent" if job.verdict == "EQUIVALENT" else "not equivalent (as listed)"
        if job.mode == "prove":
            return "proved (unbounded)"
        return f"holds to depth {job.depth} (bounded)"
    return job.status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default="build", help="output folder (default: build)")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("KH_FORMAL_JOBS", "4")))
    parser.add_argument("--timeout", type=int, default=int(os.environ.get("KH_FORMAL_TIMEOUT", "1200")),
                        help="wall-clock limit of one sby proof in seconds")
    parser.add_argument("--eqy-timeout", type=int, default=int(os.environ.get("KH_EQY_TIMEOUT", "1800")),
                        help="wall-clock limit of one eqy check in seconds")
    parser.add_argument("--known", default=KNOWN)
    parser.add_argument("names", nargs="*", help="proofs to run (default: all)")
    args = parser.parse_args()

    for tool in ("sby", "eqy", "yosys", "yosys-abc", "yices-smt2"):
        if shutil.which(tool) is None:
            print(f"formal: FAIL, {tool} is not on PATH")
            return 1

    try:
        known = parse_known(args.known)
        jobs = []
        for name in sorted(os.listdir(HERE)):
            if name.endswith(".sby"):
                jobs += sby_jobs(os.path.join(HERE, name))
        with open(EQY_ROWS) as handle:
            rows = [line.split("#")[0].strip() for line in handle]
        for row in filter(None, rows):
            job = Job(f"eqy_{row}", "eqy", row)
            job.mode = "equivalence"
            job.engine = "eqy"
            job.properties = ["mutant_ports"]
            jobs.append(job)
        # Start the eqy checks first, because they take the longest
        jobs.sort(key=lambda job: job.kind != "eqy")
    except (TableError, OSError) as error:
        print(f"formal: FAIL, {error}")
        return 1
    if args.names:
        jobs = [job for job in jobs if job.name in args.names]
        missing = set(args.names) - {job.name for job in jobs}
        if missing:
            print(f"formal: FAIL, no proof named {', '.join(sorted(missing))}")
            return 1
    if not jobs:
        print("formal: FAIL, no proof found")
        return 1

    out = os.path.abspath(os.path.join(args.build_dir, "formal"))
    os.makedirs(out, exist_ok=True)
    print(f"formal: {len(jobs)} proofs, {args.jobs} at a time, results in {out}")
    start = time.monotonic()

    def run(job):
        print(f"formal: start {job.name} ({job.engine}, {job.mode}"
              f"{'' if job.depth is None else f', depth {job.depth}'})", flush=True)
        if job.kind == "sby":
            run_sby(job, out, args.timeout)
        else:
            run_eqy(job, out, args.eqy_timeout)
        note = " (known issue)" if job.name in known else ""
        print(f"formal: {job.name}: {job.status} in {job.seconds:.0f} s{note}"
              f"{'' if not job.detail else ', ' + job.detail}", flush=True)
        return job

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        done = list(pool.map(run, jobs))

    print("formal: results")
    failing, known_failing, known_passing = [], [], []
    for job in done:
        for prop in job.properties:
            print(f"  {job.name:<14} {prop:<14} {job.engine:<16} {result_text(job):<30} "
                  f"{job.seconds:5.0f} s")
        if job.name in known:
            (known_passing if job.status == "PASS" else known_failing).append(job.name)
        elif job.status != "PASS":
            failing.append(job.name)
    for name in known_failing:
        print(f"formal: known issue {name} still fails, as listed in doc/known_issues.rst")
    for name in known_passing:
        print(f"formal: KNOWN ISSUE NOW PASSES: {name}; remove it from doc/known_issues.rst")
    print(f"formal: {len(known_failing) + len(known_passing)} known issues, "
          f"wall time {time.monotonic() - start:.0f} s")
    print(f"{len(done) - len(failing) - len(known_failing)} passed, {len(failing)} failed")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
