#!/usr/bin/env python3
"""Merge the coverage of the test suite and judge it per unit and build."""

import argparse
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage_exclusions.txt")
PLAN = os.path.join(ROOT, "doc", "verification.rst")
TARGET = 90.0
PLAN_PAGE = "v_user/plan"
# Line points that stand for one arm of a decision
ARM_KINDS = ("if", "elsif", "else", "case")


class CoverageError(Exception):
    pass


def read_manifest(build_dir, name=run_tests.MANIFEST):
    path = os.path.join(build_dir, "tests", name)
    if not os.path.isfile(path):
        return None
    with open(path) as handle:
        return run_tests.json.load(handle)


def current_runs(build_dir):
    """Return the manifest of a coverage run of the whole table on the current sources, running it if needed."""
    manifest = read_manifest(build_dir)
    digest = run_tests.source_digest()
    if manifest and manifest.get("whole_table") and manifest.get("digest") == digest:
        print("coverage: using the runs of the last make test, which ran the whole table on these sources",
              flush=True)
        return manifest
    print("coverage: no current coverage runs, so the whole table is run with coverage", flush=True)
    command = [sys.executable, os.path.join(ROOT, "dv", "run_tests.py"), "--coverage", "--build-dir", build_dir]
    subprocess.run(command, cwd=ROOT)
    manifest = read_manifest(build_dir)
    if not manifest or manifest.get("digest") != digest or not manifest.get("whole_table"):
        raise CoverageError("the test runner wrote no coverage list for these sources")
    return manifest


def last_runs(build_dir):
    """Return the manifest of the last coverage run of the runner, whole table or not, never running one."""
    manifest = read_manifest(build_dir, run_tests.PARTIAL_MANIFEST)
    if not manifest:
        raise CoverageError("no coverage run of the test runner in this build folder")
    if manifest.get("digest") != run_tests.source_digest():
        raise CoverageError("the last coverage run was on other sources")
    print(f"coverage: partial, using the {len(manifest['runs'])} runs of the last coverage run; the figures and "
          f"cover points are reported but not judged", flush=True)
    return manifest


def merge(out_dir, build, files):
    out = os.path.join(out_dir, build)
    os.makedirs(out, exist_ok=True)
    merged = os.path.join(out, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    result = subprocess.run(["verilator_coverage", "--write", merged, *files], cwd=ROOT,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not os.path.isfile(merged):
        raise CoverageError(f"verilator_coverage could not merge the {build} build:\n{result.stdout}")
    return merged


POINT = re.compile(r"C '(.*)' (\d+)$")


def parse_points(path):
    """Read a coverage file into a list of (fields, count)."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if not line or line.startswith("# SystemC::Coverage"):
                continue
            match = POINT.match(line)
            if not match:
                raise CoverageError(f"{path}:{number}: line not understood: {line[:80]}")
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, _, value = item.partition("\x02")
                fields[key] = value
            if "f" not in fields or "l" not in fields or "page" not in fields:
                raise CoverageError(f"{path}:{number}: point without file, line or page")
            points.append((fields, int(match.group(2))))
    return points


def relative(path):
    """Repository path of a source file; the tests name sources by absolute path."""
    path = os.path.normpath(path)
    if os.path.isabs(path):
        return os.path.relpath(path, ROOT)
    return path


def unit_of(path):
    parts = path.split("/")
    if parts[0] != "rtl":
        return None
    return "rtl/" if len(parts) == 2 else f"rtl/{parts[1]}/"


def function_lines(path, name):
    """First and last line of a function or task of an RTL file."""
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.readlines()
    first = None
    for number, line in enumerate(lines, 1):
        if first is None and re.search(rf"\b(function|task)\b.*\b{re.escape(name)}\s*\(", line):
            first = number
        elif first is not None and re.search(r"\bend(function|task)\b", line):
            return first, number
    raise CoverageError(f"no function or task {name} in {path}")


def read_exclusions(path):
    """Return [(file, first, last, reason)], each with its reason on the same line.

    An entry names a line, a line range, or a function or task by name, which stays right when lines move.
    """
    entries = []
    if not os.path.isfile(path):
        raise CoverageError(f"{path} is missing")
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"(rtl/\S+\.sv):(\d+)(?:-(\d+))?\s+(\S.*)", text)
            if match:
                first = int(match.group(2))
                last = int(match.group(3) or first)
                entries.append((match.group(1), first, last, match.group(4)))
                continue
            match = re.fullmatch(r"(rtl/\S+\.sv):([A-Za-z_]\w*)\s+(\S.*)", text)
            if not match:
                raise CoverageError(f"{path}:{number}: expected 'rtl/FILE.sv:LINE[-LINE] reason' or "
                                    f"'rtl/FILE.sv:FUNCTION reason'")
            first, last = function_lines(match.group(1), match.group(2))
            entries.append((match.group(1), first, last, match.group(3)))
    return entries


def list_table_rows(lines, heading):
    """First cells of the list-table under a section heading of an .rst page."""
    cells = []
    inside = False
    first_cell = False
    for index, line in enumerate(lines):
        if index + 1 < len(lines) and re.fullmatch(r"-{3,}", lines[index + 1].strip()):
            inside = line.strip() == heading
            continue
        if not inside:
            continue
        match = re.match(r"\s*\* - (.*)", line)
        if match:
            cells.append(match.group(1).strip())
            first_cell = True
        elif not line.strip() or re.match(r"\s*- ", line):
            first_cell = False
        elif first_cell:
            cells[-1] += " " + line.strip()
    return cells


def read_known_misses(path):
    """Coverage rows of the Missed targets table: (unit or 'total', figure, build) and (bin, build)."""
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle]
    figures, bins = set(), set()
    for cell in list_table_rows(lines, "Missed targets"):
        text = cell.replace("``", "")
        match = re.fullmatch(r"[Cc]overage of (rtl/\S*|all RTL) (lines|branches) in the (default|lean) build", text)
        if match:
            unit = "total" if match.group(1) == "all RTL" else match.group(1)
            figures.add((unit, match.group(2), match.group(3)))
            continue
        match = re.fullmatch(r"[Cc]over point (\S+) in the (default|lean) build", text)
        if match:
            bins.add((match.group(1), match.group(2)))
    return figures, bins


def expand(pattern):
    """Expand {a,b} lists and {0..f} hex digit ranges in a bin name."""
    match = re.search(r"\{([^}]*)\}", pattern)
    if not match:
        return [pattern]
    body = match.group(1)
    if ".." in body:
        first, last = body.split("..")
        choices = [f"{value:x}" for value in range(int(first, 16), int(last, 16) + 1)]
    else:
        choices = body.split(",")
    names = []
    for choice in choices:
        names += expand(pattern[:match.start()] + choice + pattern[match.end():])
    return names


def read_plan(path):
    """Bins of the Cover points table of the test plan: name to the builds it applies to."""
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle]
    bins = {}
    inside = False
    for index, line in enumerate(lines):
        if index + 1 < len(lines) and re.fullmatch(r"-{3,}", lines[index + 1].strip()):
            inside = line.strip() == "Cover points"
            continue
        if not inside:
            continue
        match = re.match(r"``([a-z0-9_.{},]+)``\s+(default,lean|default|lean)\s", line + " ")
        if match:
            for name in expand(match.group(1)):
                bins[name] = match.group(2).split(",")
    if not bins:
        raise CoverageError(f"{path}: no bins found in its Cover points table")
    return bins


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def judge_build(build, points, exclusions, used_exclusions):
    """Return {unit: {figure: (hit, total)}} and the plan bins {name: count} of one build."""
    sources = {}
    plan = {}
    for fields, count in points:
        page = fields["page"]
        if page == PLAN_PAGE:
            name = fields.get("o", "")
            plan[name] = plan.get(name, 0) + count
            continue
        path = relative(fields["f"])
        unit = unit_of(path)
        if unit is None:
            continue
        kind = fields.get("t", page.split("/")[0][2:])
        if kind not in ("line", "branch", "user"):
            continue
        # A point is its place in the source; every instance and parameter set of a module adds to it
        key = (path, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
        sources[key] = sources.get(key, 0) + count

    figures = {}
    missed = []
    for (path, line, column, kind, arm), count in sorted(sources.items()):
        excluded = False
        for index, (file, first, last, _) in enumerate(exclusions):
            if file == path and first <= line <= last:
                excluded = True
                used_exclusions.add(index)
        unit = unit_of(path)
        groups = []
        if kind == "line":
            groups.append("lines")
        if kind == "branch" or (kind == "line" and arm in ARM_KINDS):
            groups.append("branches")
        if kind == "user":
            groups.append("cover")
        for group in groups:
            for name in (unit, "total"):
                entry = figures.setdefault(name, {}).setdefault(group, [0, 0, 0])
                if excluded:
                    entry[2] += 1
                    continue
                entry[1] += 1
                if count:
                    entry[0] += 1
        if not count and not excluded:
            missed.append(f"{path}:{line} {kind} {arm}".rstrip())
    return figures, plan, missed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build"))
    parser.add_argument("--exclusions", default=EXCLUSIONS)
    parser.add_argument("--known", default=run_tests.KNOWN)
    parser.add_argument("--plan", default=PLAN)
    parser.add_argument("--partial", action="store_true",
                        help="report the runs of the last coverage run only, without judging the targets")
    args = parser.parse_args()
    build_dir = os.path.abspath(args.build_dir)

    failures = []
    known_misses = []
    # A partial run reports its figures and bins as notes, because it cannot meet the targets
    unjudged = []
    out_dir = os.path.join(build_dir, "coverage", "partial" if args.partial else "")
    try:
        if shutil.which("verilator_coverage") is None:
            raise CoverageError("verilator_coverage is not on PATH")
        exclusions = read_exclusions(args.exclusions)
        known_figures, known_bins = read_known_misses(args.known)
        known_tests = run_tests.parse_known(args.known)
        plan_bins = read_plan(args.plan)
        manifest = last_runs(build_dir) if args.partial else current_runs(build_dir)
    except (CoverageError, run_tests.TableError, OSError, ValueError) as error:
        print(f"coverage: FAIL, {error}")
        return 1

    used_exclusions = set()
    summary = []
    for build in run_tests.BUILDS:
        runs = {label: run for label, run in manifest["runs"].items() if run["build"] == build}
        files = []
        for label, run in sorted(runs.items()):
            if not run["coverage"] or not os.path.isfile(run["coverage"]):
                text = f"{label} wrote no coverage file ({run['status']})"
                if label in known_tests or label.split("[")[0] in known_tests:
                    known_misses.append(text + ", a known failing test")
                else:
                    failures.append(text)
            else:
                files.append(run["coverage"])
                if run["status"] != "PASS":
                    print(f"coverage: note: {label} ended {run['status']}; its coverage is counted")
        if not files:
            if not (args.partial and not runs):
                failures.append(f"no coverage file in the {build} build")
            continue
        try:
            merged = merge(out_dir, build, files)
            points = parse_points(merged)
        except (CoverageError, OSError) as error:
            failures.append(str(error))
            continue
        figures, plan, missed = judge_build(build, points, exclusions, used_exclusions)
        with open(os.path.join(out_dir, build, "missed.txt"), "w") as handle:
            handle.write("\n".join(missed) + "\n")

        # Figures per unit
        print(f"coverage: {build} build, {len(files)} runs merged into "
              f"{os.path.relpath(merged, ROOT)}")
        print(f"  {'unit':16s} {'lines':>24s} {'branches':>24s} {'excluded':>9s}")
        units = sorted(name for name in figures if name != "total") + ["total"]
        for unit in units:
            row = []
            excluded = 0
            for group in ("lines", "branches"):
                hit, total, skipped = figures[unit].get(group, [0, 0, 0])
                excluded += skipped
                if not total:
                    row.append("no points")
                    continue
                row.append(f"{percent(hit, total):6.1f}% ({hit:5d}/{total:5d})")
                summary.append(f"{build}\t{unit}\t{group}\t{hit}\t{total}\t{percent(hit, total):.1f}")
                if percent(hit, total) < TARGET:
                    text = f"{unit} {group} at {percent(hit, total):.1f}% in the {build} build, below {TARGET:.0f}%"
                    if args.partial:
                        unjudged.append(text)
                    elif (unit, group, build) in known_figures:
                        known_misses.append(text)
                    else:
                        failures.append(text)
            if unit == "total" and row[0] == "no points":
                failures.append(f"no RTL line points in the {build} build")
            print(f"  {unit:16s} {row[0]:>24s} {row[1]:>24s} {excluded:9d}")

        # Cover points of the test plan
        wanted = sorted(name for name, builds in plan_bins.items() if build in builds)
        hit_bins = sum(1 for name in wanted if plan.get(name, 0) > 0)
        print(f"  test plan cover points: {hit_bins} of {len(wanted)} hit")
        for name in sorted(plan):
            if name not in plan_bins:
                failures.append(f"cover point {name} of the harness is not in the test plan")
        for name in wanted:
            if name not in plan:
                text = f"cover point {name} is never sampled in the {build} build"
                (unjudged if args.partial else failures).append(text)
            elif plan[name] == 0:
                text = f"cover point {name} never hit in the {build} build"
                if args.partial:
                    unjudged.append(text)
                elif (name, build) in known_bins:
                    known_misses.append(text)
                else:
                    failures.append(text)
            else:
                print(f"    {name:32s} {plan[name]:10d}")

    for index, (file, first, last, _) in enumerate(exclusions):
        if index not in used_exclusions and not args.partial:
            failures.append(f"exclusion {file}:{first}-{last} matches no coverage point")
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "summary.tsv"), "w") as handle:
        handle.write("build\tunit\tfigure\thit\tpoints\tpercent\n" + "\n".join(summary) + "\n")

    for text in unjudged:
        print(f"coverage: not judged in a partial run: {text}")
    for text in known_misses:
        print(f"coverage: known miss: {text}")
    for text in failures:
        print(f"coverage: FAIL: {text}")
    print(f"coverage: {len(known_misses)} known misses, {len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
