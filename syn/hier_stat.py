#!/usr/bin/env python3
"""Sum the generic cells and flop bits of each submodule of a Yosys stat report."""
import re
import sys


def parse(text):
    """Return {module: (cells, flops, {submodule: count})}."""
    mods = {}
    parts = re.split(r"^=== (.+?) ===$", text, flags=re.M)
    for i in range(1, len(parts), 2):
        name, body = parts[i], parts[i + 1]
        if name == "design hierarchy":
            continue
        m = re.search(r"^\s+(\d+) cells$", body, re.M)
        if not m:
            raise SystemExit(f"hier_stat: no cell count for {name}")
        flops = sum(int(n) for n, t in re.findall(r"^\s+(\d+)\s+(\$_\S+)$", body, re.M) if "DFF" in t)
        subs = {}
        sm = re.search(r"submodules\n((?:\s+\d+\s+\S+\n)+)", body)
        if sm:
            for n, sub in re.findall(r"^\s+(\d+)\s+(\S+)$", sm.group(1), re.M):
                subs[sub] = int(n)
        mods[name] = (int(m.group(1)), flops, subs)
    return mods


def total(mods, name):
    cells, flops, subs = mods[name]
    for sub, count in subs.items():
        if sub in mods:
            c, f = total(mods, sub)
            cells += c * count
            flops += f * count
    return cells, flops


def main():
    if len(sys.argv) != 3:
        raise SystemExit("usage: hier_stat.py STAT_FILE TOP")
    with open(sys.argv[1], encoding="utf-8") as f:
        mods = parse(f.read())
    top = sys.argv[2]
    if top not in mods:
        raise SystemExit(f"hier_stat: {top} not in the report")
    cells, flops, subs = mods[top]
    print(f"{'module':50s} {'cells':>8s} {'flops':>8s}")
    print(f"{top + ' (own logic)':50s} {cells:8d} {flops:8d}")
    for sub in subs:
        c, f = total(mods, sub)
        print(f"{sub.split('$')[0] + ' ' + sub.split('.')[-1]:50s} {c:8d} {f:8d}")
    c, f = total(mods, top)
    print(f"{'total':50s} {c:8d} {f:8d}")


if __name__ == "__main__":
    main()
