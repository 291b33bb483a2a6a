#!/usr/bin/env python3
"""Elaboration check: run syn/elab.tcl in Yosys and judge its log and netlist."""

import argparse
import json
import os
import re
import shutil
import subprocess
import sys

SYN_DIR = os.path.dirname(os.path.abspath(__file__))
ALLOWED_LATCH_FILES = {"kh_clk_gate.sv"}
MARKERS = ["KH_ELAB read", "KH_ELAB scc", "KH_ELAB check", "KH_ELAB done"]


def is_latch(cell_type):
    return (cell_type in {"$dlatch", "$adlatch", "$dlatchsr", "$sr"}
            or cell_type.startswith("$_DLATCH") or cell_type.startswith("$_SR_"))


def src_files(attributes):
    files = set()
    for item in attributes.get("src", "").split("|"):
        if item:
            files.add(os.path.basename(item.split(":")[0]))
    return files


def bit_name(name, index, width):
    return name if width == 1 else f"{name}[{index}]"


def check_netlist(path, top):
    """Return (latches, undriven, multi_driven, errors) found in the netlist."""
    with open(path) as handle:
        design = json.load(handle)
    modules = design["modules"]
    if top not in modules:
        return [], [], [], [f"top module {top} is not in the netlist"]
    module = modules[top]
    errors = []

    # Latches outside the clock gate
    latches = []
    for name, cell in module["cells"].items():
        if is_latch(cell["type"]):
            files = src_files(cell.get("attributes", {}))
            if not files or not files <= ALLOWED_LATCH_FILES:
                where = ",".join(sorted(files)) or "no source"
                latches.append(f"{name} ({cell['type']}, {where})")

    # Nets tied to x or z have no driver in the source
    undriven = []
    for name, net in module["netnames"].items():
        bits = net["bits"]
        loose = [i for i, b in enumerate(bits) if b in ("x", "z")]
        if loose and not net.get("hide_name"):
            shown = ", ".join(bit_name(name, i, len(bits)) for i in loose[:4])
            more = f" and {len(loose) - 4} more" if len(loose) > 4 else ""
            undriven.append(shown + more)

    # Count drivers of every bit
    drivers = {}
    for name, port in module["ports"].items():
        if port["direction"] in ("input", "inout"):
            for bit in port["bits"]:
                if isinstance(bit, int):
                    drivers.setdefault(bit, []).append(f"port {name}")
    for name, cell in module["cells"].items():
        directions = cell.get("port_directions")
        if directions is None:
            errors.append(f"cell {name} of type {cell['type']} has no port directions")
            continue
        for port, bits in cell["connections"].items():
            if directions.get(port) in ("output", "inout"):
                for bit in bits:
                    if isinstance(bit, int):
                        drivers.setdefault(bit, []).append(f"cell {name}")
    names = {}
    for name, net in module["netnames"].items():
        for index, bit in enumerate(net["bits"]):
            if isinstance(bit, int) and (bit not in names or not net.get("hide_name")):
                names[bit] = bit_name(name, index, len(net["bits"]))
    multi_driven = [f"{names.get(bit, bit)} by {', '.join(sources)}"
                    for bit, sources in sorted(drivers.items()) if len(sources) > 1]
    return latches, undriven, multi_driven, errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", default="kh_nvme")
    parser.add_argument("--label", default="default")
    parser.add_argument("--out", required=True)
    parser.add_argument("sources", nargs=argparse.REMAINDER,
                        help="slang arguments after --, e.g. -- -F rtl/kh_nvme.f")
    args = parser.parse_args()
    sources = [s for s in args.sources if s != "--"]
    label = f"elab {args.label} ({args.top})"

    # Check tools and inputs
    if shutil.which("yosys") is None:
        print(f"{label}: FAIL, yosys is not on PATH")
        return 1
    if not sources:
        print(f"{label}: FAIL, no sources given")
        return 1
    for index, item in enumerate(sources):
        if index > 0 and sources[index - 1] in ("-f", "-F") or item.endswith(".sv"):
            if not os.path.isfile(item):
                print(f"{label}: FAIL, missing file {item}")
                return 1

    # Run Yosys
    os.makedirs(args.out, exist_ok=True)
    log_path = os.path.join(args.out, "yosys.log")
    json_path = os.path.join(args.out, "elab.json")
    if os.path.exists(json_path):
        os.remove(json_path)
    env = dict(os.environ)
    env["KH_ELAB_TOP"] = args.top
    env["KH_ELAB_SOURCES"] = " ".join(sources)
    env["KH_ELAB_JSON"] = json_path
    print(f"{label}: running yosys, log in {log_path}", flush=True)
    result = subprocess.run(
        ["yosys", "-q", "-l", log_path, "-c", os.path.join(SYN_DIR, "elab.tcl")],
        env=env, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(log_path, errors="replace") as handle:
        log = handle.read()
    failures = []

    # Read the log
    for marker in MARKERS:
        if marker not in log:
            failures.append(f"log line '{marker}' not found")
    scc = re.findall(r"^Found (\d+) SCCs\.$", log, re.M)
    if not scc:
        failures.append("scc total not found in log")
    elif int(scc[-1]) != 0:
        failures.append(f"scc found {scc[-1]} combinational loops")
    problems = re.findall(r"^Found and reported (\d+) problems\.$", log, re.M)
    if not problems:
        failures.append("check result not found in log")
    elif int(problems[-1]) != 0:
        failures.append(f"check reported {problems[-1]} problems")
    for line in log.splitlines():
        if re.match(r"^(Warning|ERROR): .*(logic loop|conflicting drivers|no driver)", line):
            failures.append("yosys: " + line.strip())
        elif line.startswith("ERROR:"):
            failures.append("yosys: " + line.strip())
        elif re.search(r": error: ", line):
            failures.append("slang: " + line.strip())
    if result.returncode != 0:
        failures.append(f"yosys exited with {result.returncode}")

    # Read the netlist
    if os.path.isfile(json_path):
        latches, undriven, multi_driven, errors = check_netlist(json_path, args.top)
        failures += [f"latch outside kh_clk_gate: {x}" for x in latches]
        failures += [f"undriven: {x}" for x in undriven]
        failures += [f"multiply driven: {x}" for x in multi_driven]
        failures += errors
        print(f"{label}: {len(latches)} latches outside kh_clk_gate, "
              f"{len(undriven)} undriven nets, {len(multi_driven)} multiply driven bits, "
              f"{scc[-1] if scc else '?'} loops found by scc, "
              f"{problems[-1] if problems else '?'} check problems")
    else:
        failures.append("netlist was not written")

    if failures:
        for failure in failures[:50]:
            print(f"{label}:   {failure}")
        if len(failures) > 50:
            print(f"{label}:   ... {len(failures) - 50} more")
        print(f"{label}: FAIL")
        return 1
    print(f"{label}: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
