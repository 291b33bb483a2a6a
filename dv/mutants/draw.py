#!/usr/bin/env python3
"""Draw one-line faults for a unit with shuf and add them to the mutant table.

Lines are drawn from rtl/<unit>/*.sv, half of them in control logic, with
shuf fed by a random source that is generated from the unit name, so the same
sources give the same draw. Each line's fault is picked, again with shuf, from
the operators below that apply to it. Rows already in the table are kept and
their lines are not drawn again.
"""

import argparse
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "table.tsv")
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test", "waiver"]
HEADER = [
    "# Deliberate test faults. Each row is a one-line change that dv/mutants/run.sh applies",
    "# to a copy of rtl/ and runs against the named test, which must fail. The design itself",
    "# never contains them. Rows are added by dv/mutants/draw.py and never rewritten; a row",
    "# leaves only if it does not build or its line is gone. At most two rows carry a waiver.",
    "# Columns, separated by tabs: " + " ".join(COLUMNS),
]
SKIPPED_UNITS = {"common", "lint"}
RANDOM_BYTES = 1 << 20

# A signal with its fields and selects, as an operand of & and |
OPERAND = r"~?\w+(?:\.\w+|\[[^\[\]]*\])*"

# Fault operators: name, pattern, replacement (applied to the first match)
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("plus_to_minus", r"\+ 1\b", "- 1"),
    ("minus_to_plus", r"- 1\b", "+ 1"),
    ("lt_to_le", r"(?<=[\w\)\]] )<(?= )", "<="),
    ("ge_to_gt", r"(?<=[\w\)\]] )>=(?= )", ">"),
    ("gt_to_ge", r"(?<=[\w\)\]] )>(?= )", ">="),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("invert_if", None, None),
    ("drop_and_term", rf"(?<![\w.\]'&|~])({OPERAND}) & {OPERAND}(?![\w.\[('])", r"\1"),
    ("drop_or_term", rf"(?<![\w.\]'&|~])({OPERAND}) \| {OPERAND}(?![\w.\[('])", r"\1"),
]
GENERATE = re.compile(r"^\s*(end\s+)?(else\s+)?(if|for|case)\b")
CONTROL_NAMES = re.compile(r"\b\w*(state|valid|ready|_st|fsm)\w*\b")
DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|int|typedef|parameter|localparam|module|"
    r"endmodule|import|function|endfunction|task|endtask|package|`)\b")


def invert_if(code):
    """Turn the condition of the first 'if (' on the line into its negation."""
    start = code.find("if (")
    if start < 0:
        return None
    depth = 0
    for index in range(start + 3, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                condition = code[start + 4:index]
                return code[:start] + "if (!(" + condition + "))" + code[index + 1:]
    return None


def mutate(code, operator):
    """Return the line with the operator applied once, or None if it does not apply."""
    name, pattern, replacement = operator
    if name == "invert_if":
        return invert_if(code)
    changed, count = re.subn(pattern, replacement, code, count=1)
    return changed if count else None


def split_comment(text):
    index = text.find("//")
    return (text, "") if index < 0 else (text[:index], text[index:])


def candidates(path):
    """Yield (line number, text, is_control, operator names) for each line a fault fits."""
    with open(path) as handle:
        lines = handle.read().splitlines()
    in_block_comment = False
    skip_depth = 0
    always_depth = None
    waiting = False
    for number, text in enumerate(lines, 1):
        code, _ = split_comment(text)
        stripped = code.strip()

        # Skip comments and everything between `ifndef SYNTHESIS and its `endif
        if in_block_comment:
            if "*/" in text:
                in_block_comment = False
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue
        if re.match(r"`ifndef\s+SYNTHESIS\b", stripped):
            skip_depth = 1
            continue
        if skip_depth:
            if stripped.startswith("`if"):
                skip_depth += 1
            elif stripped.startswith("`endif"):
                skip_depth -= 1
            continue

        # Follow always blocks by begin and end
        opened = re.match(r"always(_ff|_comb|_latch)?\b", stripped) is not None
        if opened:
            always_depth, waiting = 0, True
        inside_always = always_depth is not None
        if inside_always:
            opens = len(re.findall(r"\bbegin\b", code)) + len(re.findall(r"\bcase\b", code))
            closes = len(re.findall(r"\bend\b", code)) + len(re.findall(r"\bendcase\b", code))
            always_depth += opens - closes
            if waiting and opens:
                waiting = False
            elif (waiting and ";" in code) or (not waiting and always_depth <= 0):
                always_depth = None

        # Leave out declarations, resets and generate constructs
        if not stripped or "\t" in text or DECLARATION.match(code) or opened:
            continue
        if "rst_ni" in code or "genvar" in code:
            continue
        if not inside_always and GENERATE.match(code):
            continue
        operators = [op[0] for op in OPERATORS if mutate(code, op) is not None]
        if not operators:
            continue
        assigned = re.match(r"^\s*(assign\s+)?([\w.\[\]:]+)\s*(<=|=)[^=]", code)
        control = ((inside_always and re.search(r"\bif\s*\(|\bcase\s*\(|\?", code) is not None)
                   or (assigned is not None and CONTROL_NAMES.search(assigned.group(2)) is not None))
        yield number, text, control, operators


def random_source(directory, text):
    """Write a deterministic random source for shuf made from text."""
    path = os.path.join(directory, re.sub(r"\W", "_", text)[:60] + ".rand")
    pattern = (text + "\n").encode()
    with open(path, "wb") as handle:
        handle.write((pattern * (RANDOM_BYTES // len(pattern) + 1))[:RANDOM_BYTES])
    return path


def shuf(items, count, source):
    """Pick count items with shuf and the given random source."""
    if count <= 0 or not items:
        return []
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.splitlines()


def read_table(path):
    rows = []
    if os.path.isfile(path):
        with open(path) as handle:
            for raw in handle:
                line = raw.rstrip("\n")
                if not line or line.startswith("#"):
                    continue
                fields = line.split("\t")
                if len(fields) != len(COLUMNS):
                    raise ValueError(f"{path}: row has {len(fields)} columns: {line}")
                rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--unit", required=True, help="unit folder under rtl/, e.g. buf")
    parser.add_argument("--count", type=int, required=True, help="number of rows to add")
    parser.add_argument("--test", help="test that must catch the faults (default: the unit name)")
    parser.add_argument("--control", type=int,
                        help="rows to draw from control logic (default: half of --count, rounded up), "
                             "so that the whole table can be kept at half control logic")
    parser.add_argument("--root", default=ROOT,
                        help="tree that holds rtl/ (default: the repository)")
    parser.add_argument("--table", default=TABLE, help="mutant table (default: dv/mutants/table.tsv)")
    args = parser.parse_args()

    if args.unit in SKIPPED_UNITS:
        print(f"draw: faults are drawn from the units only, not from rtl/{args.unit}")
        return 1
    unit_dir = os.path.join(args.root, "rtl", args.unit)
    files = sorted(f for f in os.listdir(unit_dir) if f.endswith(".sv") and not f.endswith("_pkg.sv")) \
        if os.path.isdir(unit_dir) else []
    if not files:
        print(f"draw: no SystemVerilog files in {unit_dir}")
        return 1
    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}

    # Collect candidate lines by class
    pools = {"control": [], "other": []}
    details = {}
    for name in files:
        rel = f"rtl/{args.unit}/{name}"
        for number, text, control, operators in candidates(os.path.join(unit_dir, name)):
            if (rel, str(number)) in taken:
                continue
            key = f"{rel}:{number}"
            pools["control" if control else "other"].append(key)
            details[key] = (rel, number, text, operators)
    print(f"draw: {args.unit}: {len(pools['control'])} control lines and "
          f"{len(pools['other'])} other lines to draw from")

    # Draw half from control logic, the rest from other lines
    want_control = (args.count + 1) // 2 if args.control is None else min(args.control, args.count)
    want_other = args.count - want_control
    with tempfile.TemporaryDirectory() as scratch:
        picked_control = shuf(pools["control"], want_control,
                              random_source(scratch, f"kh-mutants-{args.unit}-control"))
        picked_other = shuf(pools["other"], want_other + want_control - len(picked_control),
                            random_source(scratch, f"kh-mutants-{args.unit}-other"))
        if len(picked_other) < want_other:
            extra = [k for k in pools["control"] if k not in picked_control]
            picked_control += shuf(extra, want_other - len(picked_other),
                                   random_source(scratch, f"kh-mutants-{args.unit}-extra"))
        if len(picked_control) + len(picked_other) < args.count:
            print(f"draw: only {len(picked_control) + len(picked_other)} lines could be drawn")

        # Pick each line's fault
        next_id = 1 + max([int(row["id"][1:]) for row in rows if row["id"][1:].isdigit()] or [0])
        new_rows = []
        for cls, keys in (("control", picked_control), ("other", picked_other)):
            for key in keys:
                rel, number, text, operators = details[key]
                operator_name = shuf(operators, 1, random_source(scratch, f"{args.unit}-{key}"))[0]
                operator = next(op for op in OPERATORS if op[0] == operator_name)
                code, comment = split_comment(text)
                new_text = (mutate(code, operator) + comment).strip()
                new_rows.append({
                    "id": f"M{next_id:03d}", "unit": args.unit, "class": cls, "file": rel,
                    "line": str(number), "old": text.strip(), "new": new_text,
                    "test": args.test or args.unit, "waiver": ""})
                next_id += 1

    # Append the rows
    exists = os.path.isfile(args.table)
    with open(args.table, "a") as handle:
        if not exists:
            handle.write("\n".join(HEADER) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[c] for c in COLUMNS) + "\n")
            print(f"draw: {row['id']} {row['class']:7s} {row['file']}:{row['line']}")
            print(f"        - {row['old']}")
            print(f"        + {row['new']}")
    print(f"draw: added {len(new_rows)} rows to {os.path.relpath(args.table, os.getcwd())}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
