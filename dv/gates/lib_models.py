#!/usr/bin/env python3
# Functional cell models from Liberty

"""Write SystemVerilog models of the standard cells of a netlist from their Liberty functions."""

import argparse
import gzip
import os
import re
import sys

KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign", "parameter",
            "localparam", "defparam", "supply0", "supply1", "tri"}
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*$")
MODULE = re.compile(r"^\s*module\s+([A-Za-z_][\w$]*)")
TOKEN = re.compile(r'"(?:[^"\\]|\\.)*"|[{}();:,]|[^\s{}();:,"]+')


class ModelError(Exception):
    pass


class Group:
    def __init__(self, kind, args):
        self.kind = kind
        self.args = args
        self.attrs = {}
        self.groups = []


def unquote(text):
    if len(text) >= 2 and text[0] == '"' and text[-1] == '"':
        return text[1:-1]
    return text


def parse_liberty(path, wanted):
    """Return {cell name: Group} for the wanted cells of one Liberty file."""
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt", errors="replace") as handle:
        text = handle.read()
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = text.replace("\\\n", " ").replace("\\\r\n", " ")
    tokens = TOKEN.findall(text)
    cells = {}
    stack = []
    i = 0
    count = len(tokens)
    while i < count:
        token = tokens[i]
        if token == "}":
            group = stack.pop()
            if group is not None and group.kind == "cell" and len(stack) == 1:
                cells[group.args[0]] = group
            i += 1
            continue
        if token == ";":
            i += 1
            continue
        after = tokens[i + 1] if i + 1 < count else ""
        if after == ":":
            # Simple attribute
            value = tokens[i + 2] if i + 2 < count else ""
            i += 3
            if i < count and tokens[i] == ";":
                i += 1
            if stack and stack[-1] is not None:
                stack[-1].attrs[token] = unquote(value)
            continue
        if after == "(":
            # Group or complex attribute
            j = i + 2
            args = []
            while j < count and tokens[j] != ")":
                if tokens[j] != ",":
                    args.append(unquote(tokens[j]))
                j += 1
            j += 1
            if j < count and tokens[j] == "{":
                parent = stack[-1] if stack else None
                if not stack:
                    keep = token == "library"
                elif token == "cell":
                    keep = len(stack) == 1 and bool(args) and args[0] in wanted
                else:
                    keep = len(stack) == 2 and parent is not None and parent.kind == "cell"
                group = Group(token, args) if keep else None
                if group is not None and parent is not None and parent.kind == "cell":
                    parent.groups.append(group)
                stack.append(group)
                j += 1
            elif j < count and tokens[j] == ";":
                j += 1
            i = j
            continue
        raise ModelError(f"{path}: cannot parse near token {i} '{token}'")
    if stack:
        raise ModelError(f"{path}: {len(stack)} groups not closed")
    return cells


class Expression:
    """Translate a Liberty Boolean expression to SystemVerilog."""

    TOKENS = re.compile(r"\s*([A-Za-z_][\w\[\]]*|[01]|[!'*&+|^()])")

    def __init__(self, text, names, where):
        self.where = where
        self.names = names
        self.items = []
        position = 0
        text = text.strip()
        while position < len(text):
            match = self.TOKENS.match(text, position)
            if not match:
                raise ModelError(f"{where}: cannot read '{text[position:]}' in '{text}'")
            self.items.append(match.group(1))
            position = match.end()
            while position < len(text) and text[position].isspace():
                position += 1
        self.position = 0

    def peek(self):
        return self.items[self.position] if self.position < len(self.items) else None

    def take(self):
        item = self.peek()
        self.position += 1
        return item

    def translate(self):
        result = self.parse_or()
        if self.peek() is not None:
            raise ModelError(f"{self.where}: unexpected '{self.peek()}'")
        return result

    def parse_or(self):
        terms = [self.parse_and()]
        while self.peek() in ("+", "|"):
            self.take()
            terms.append(self.parse_and())
        return terms[0] if len(terms) == 1 else "(" + " | ".join(terms) + ")"

    def parse_and(self):
        terms = [self.parse_xor()]
        while True:
            item = self.peek()
            if item in ("*", "&"):
                self.take()
                terms.append(self.parse_xor())
            elif item is not None and item not in ("+", "|", ")", "^", "'"):
                # Juxtaposed operands are ANDed
                terms.append(self.parse_xor())
            else:
                break
        return terms[0] if len(terms) == 1 else "(" + " & ".join(terms) + ")"

    def parse_xor(self):
        terms = [self.parse_unary()]
        while self.peek() == "^":
            self.take()
            terms.append(self.parse_unary())
        return terms[0] if len(terms) == 1 else "(" + " ^ ".join(terms) + ")"

    def parse_unary(self):
        item = self.take()
        if item == "!":
            result = "~" + self.parse_unary()
        elif item == "(":
            result = self.parse_or()
            if self.take() != ")":
                raise ModelError(f"{self.where}: missing ')'")
        elif item in ("0", "1"):
            result = "1'b" + item
        elif item is not None and item in self.names:
            result = self.names[item]
        else:
            raise ModelError(f"{self.where}: unknown name '{item}'")
        while self.peek() == "'":
            self.take()
            result = "~" + result
        return result


def state_value(text, where):
    if text == "L":
        return "1'b0"
    if text == "H":
        return "1'b1"
    raise ModelError(f"{where}: clear and preset together give '{text}', which has no model")


def edge_event(expression, local, locals_, body):
    """Return the event and the level of a clock, clear or preset expression."""
    if re.fullmatch(r"[A-Za-z_]\w*", expression):
        return f"posedge {expression}", expression
    if re.fullmatch(r"~[A-Za-z_]\w*", expression):
        return f"negedge {expression[1:]}", expression
    locals_.append(local)
    body.append(f"  assign {local} = {expression};")
    return f"posedge {local}", local


def cell_template(cell):
    """Return the ports, local variables and body of a cell's model."""
    name = cell.args[0]
    pins = {}
    for group in cell.groups:
        if group.kind == "pin":
            if len(group.args) != 1:
                raise ModelError(f"{name}: pin group with {len(group.args)} names")
            pins[group.args[0]] = group
        elif group.kind in ("bus", "bundle"):
            raise ModelError(f"{name}: {group.kind} pins have no model")

    ports = []
    locals_ = []
    names = {}
    for pin, group in pins.items():
        direction = group.attrs.get("direction")
        if group.attrs.get("three_state"):
            raise ModelError(f"{name}: three-state pin {pin} has no model")
        if direction == "input":
            ports.append(f"input  logic {pin}")
        elif direction == "output":
            ports.append(f"output logic {pin}")
        elif direction == "internal":
            locals_.append(pin)
        else:
            raise ModelError(f"{name}: pin {pin} has direction '{direction}'")
        names[pin] = pin

    body = []
    state = [group for group in cell.groups if group.kind in ("ff", "latch", "statetable")]
    if len(state) > 1:
        raise ModelError(f"{name}: {len(state)} state groups")
    for group in state:
        where = f"{name} {group.kind}"
        if group.kind == "statetable":
            inputs = group.args[0].split()
            nodes = group.args[1].split()
            if len(nodes) != 1 or nodes[0] not in locals_:
                raise ModelError(f"{where}: internal nodes '{group.args[1]}' have no model")
            node = nodes[0]
            for pin in inputs:
                if pin not in names:
                    raise ModelError(f"{where}: unknown input {pin}")
            body.append("  always_latch begin")
            body.append(f"    casez ({{{', '.join(inputs)}}})")
            for row in group.attrs.get("table", "").split(","):
                fields = [field.split() for field in row.split(":")]
                if len(fields) != 3 or len(fields[0]) != len(inputs) or fields[1] != ["-"] or len(fields[2]) != 1:
                    raise ModelError(f"{where}: row '{row.strip()}' has no model")
                bits = ""
                for level in fields[0]:
                    if level not in ("L", "H", "-"):
                        raise ModelError(f"{where}: input level '{level}' has no model")
                    bits += {"L": "0", "H": "1", "-": "?"}[level]
                label = f"{len(inputs)}'b{bits}"
                if fields[2][0] == "N":
                    body.append(f"      {label}: ;")
                else:
                    body.append(f"      {label}: {node} = {state_value(fields[2][0], where)};")
            body.append("      default: ;")
            body.append("    endcase")
            body.append("  end")
            continue

        if len(group.args) != 2:
            raise ModelError(f"{where}: expected two state variables")
        positive, negative = group.args
        for variable in (positive, negative):
            if variable in names:
                raise ModelError(f"{where}: state variable {variable} is also a pin")
            names[variable] = variable
            locals_.append(variable)
        known = dict(names)
        clear = group.attrs.get("clear")
        preset = group.attrs.get("preset")
        events = []
        clear_level = preset_level = None
        if clear:
            event, clear_level = edge_event(Expression(clear, known, where).translate(), "clear", locals_, body)
            events.append(event)
        if preset:
            event, preset_level = edge_event(Expression(preset, known, where).translate(), "preset", locals_, body)
            events.append(event)
        both = None
        if clear and preset:
            both = (state_value(group.attrs.get("clear_preset_var1", ""), where),
                    state_value(group.attrs.get("clear_preset_var2", ""), where))

        if group.kind == "ff":
            clocked = group.attrs.get("clocked_on")
            data = group.attrs.get("next_state")
            if not clocked or not data:
                raise ModelError(f"{where}: missing clocked_on or next_state")
            if group.attrs.get("clocked_on_also"):
                raise ModelError(f"{where}: clocked_on_also has no model")
            event, _ = edge_event(Expression(clocked, known, where).translate(), "clocked", locals_, body)
            events.insert(0, event)
            update = Expression(data, known, where).translate()
            body.append(f"  always_ff @({' or '.join(events)}) begin")
            if both:
                # Hold the value that clear and preset last forced, so that releasing one of them while
                # the other stays asserted acts on its level as Liberty defines, not only on its edge
                locals_ += ["forced", "held", "captured", "after_async"]
                body.append(f"    if ({clear_level} || {preset_level}) after_async <= 1'b1;")
                body.append("    else begin")
                body.append("      after_async <= 1'b0;")
                body.append(f"      captured <= {update};")
                body.append("    end")
                body.append("  end")
                body.append(f"  assign forced = {clear_level} && {preset_level} ? {both[0]} : {clear_level} ? 1'b0 : 1'b1;")
                body.append("  always_latch begin")
                body.append(f"    if ({clear_level} || {preset_level}) held = forced;")
                body.append("  end")
                body.append(f"  assign {positive} = {clear_level} || {preset_level} ? forced : "
                            "after_async ? held : captured;")
            else:
                if clear_level:
                    body.append(f"    if ({clear_level}) {positive} <= 1'b0;")
                    body.append(f"    else {positive} <= {update};")
                elif preset_level:
                    body.append(f"    if ({preset_level}) {positive} <= 1'b1;")
                    body.append(f"    else {positive} <= {update};")
                else:
                    body.append(f"    {positive} <= {update};")
                body.append("  end")
        else:
            enable = group.attrs.get("enable")
            data = group.attrs.get("data_in")
            if not enable or not data:
                raise ModelError(f"{where}: missing enable or data_in")
            enable_level = Expression(enable, known, where).translate()
            body.append("  always_latch begin")
            keyword = "if"
            if both:
                body.append(f"    if ({clear_level} && {preset_level}) {positive} = {both[0]};")
                keyword = "else if"
            if clear_level:
                body.append(f"    {keyword} ({clear_level}) {positive} = 1'b0;")
                keyword = "else if"
            if preset_level:
                body.append(f"    {keyword} ({preset_level}) {positive} = 1'b1;")
                keyword = "else if"
            body.append(f"    {keyword} ({enable_level}) {positive} = {Expression(data, known, where).translate()};")
            body.append("  end")
        if both:
            body.append(f"  assign {negative} = {clear_level} && {preset_level} ? {both[1]} : ~{positive};")
        else:
            body.append(f"  assign {negative} = ~{positive};")

    outputs = 0
    for pin, group in pins.items():
        if group.attrs.get("direction") != "output":
            continue
        function = group.attrs.get("function") or group.attrs.get("state_function")
        if not function:
            raise ModelError(f"{name}: output {pin} has no function")
        body.append(f"  assign {pin} = {Expression(function, names, f'{name} pin {pin}').translate()};")
        outputs += 1
    if outputs == 0:
        raise ModelError(f"{name}: no output pin")

    return ports, locals_, body


def model_cell(cell, prefix=""):
    ports, locals_, body = cell_template(cell)
    lines = [f"module {prefix}{cell.args[0]} ("]
    lines += [f"    {port}{',' if index + 1 < len(ports) else ''}" for index, port in enumerate(ports)]
    lines.append(");")
    for local in locals_:
        lines.append(f"  logic {local};")
    lines += body
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def cell_pins(cell):
    """Return (inputs, clock inputs, outputs) of a cell, in Liberty order."""
    inputs, clocks, outputs = [], [], []
    for group in cell.groups:
        if group.kind != "pin":
            continue
        direction = group.attrs.get("direction")
        if direction == "input":
            (clocks if group.attrs.get("clock") == "true" else inputs).append(group.args[0])
        elif direction == "output":
            outputs.append(group.args[0])
    return inputs, clocks, outputs


def write_bench(path, cells, names):
    """Write an Icarus testbench that compares each model with the PDK's own model of the cell."""
    lines = ["// Generated by dv/gates/lib_models.py", "", "`timescale 1ns / 10ps", ""]
    for name in names:
        lines.append(model_cell(cells[name], "lib_"))
    lines += ["module tb_cell_models;", "  integer failures = 0;", "  integer compared = 0;",
              "  integer step;", "  integer pattern;", ""]
    checks = []
    for index, name in enumerate(names):
        cell = cells[name]
        inputs, clocks, outputs = cell_pins(cell)
        stateful = any(group.kind in ("ff", "latch", "statetable") for group in cell.groups)
        tag = f"c{index}"
        pins = inputs + clocks
        if stateful and not clocks:
            raise ModelError(f"{name}: a cell with state has no clock pin to drive in the comparison")
        lines.append(f"  integer {tag}_known = 0;")
        width = max(len(pins), 1)
        lines.append(f"  reg [{width - 1}:0] {tag}_in;")
        for out in outputs:
            lines.append(f"  wire {tag}_ref_{out}, {tag}_lib_{out};")
        for role in ("ref", "lib"):
            connections = [f".{pin}({tag}_in[{bit}])" for bit, pin in enumerate(pins)]
            connections += [f".{out}({tag}_{role}_{out})" for out in outputs]
            module = name if role == "ref" else f"lib_{name}"
            lines.append(f"  {module} {tag}_{role} ({', '.join(connections)});")
        compare = []
        for out in outputs:
            condition = f"{tag}_ref_{out} !== 1'bx && " if stateful else ""
            compare.append(f"      if ({condition}{tag}_ref_{out} !== {tag}_lib_{out}) begin")
            compare.append(f"        if (failures < 20) $display(\"cell models: {name} {out} is %b, PDK model %b, "
                           f"inputs {' '.join(pins)} = %b\", {tag}_lib_{out}, {tag}_ref_{out}, {tag}_in);")
            compare.append("        failures = failures + 1;")
            compare.append("      end")
            compare.append(f"      if ({tag}_ref_{out} !== 1'bx) begin")
            compare.append("        compared = compared + 1;")
            compare.append(f"        {tag}_known = {tag}_known + 1;")
            compare.append("      end")
        body = []
        if not stateful:
            body.append(f"    for (pattern = 0; pattern < {1 << len(pins)}; pattern = pattern + 1) begin")
            body.append(f"      {tag}_in = pattern;")
            body.append("      #1;")
            body += compare
            body.append("    end")
        else:
            # Drive random inputs around clock edges, and compare where the PDK model has left its unknown state
            clock_bits = [pins.index(clock) for clock in clocks]
            body.append(f"    {tag}_in = 0;")
            body.append("    for (step = 0; step < 400; step = step + 1) begin")
            body.append("      pattern = $random;")
            for bit in range(len(inputs)):
                body.append(f"      {tag}_in[{bit}] = pattern[{bit}];")
            body.append("      #1;")
            body += compare
            for bit in clock_bits:
                body.append(f"      {tag}_in[{bit}] = ~{tag}_in[{bit}];")
            body.append("      #1;")
            body += compare
            body.append("    end")
        checks.append(f"    // {name}")
        checks += body
        checks.append(f"    if ({tag}_known == 0) begin")
        checks.append(f"      $display(\"cell models: {name} never had a known output\");")
        checks.append("      failures = failures + 1;")
        checks.append("    end")
    lines.append("")
    lines.append("  initial begin")
    lines += checks
    lines.append(f"    $display(\"cell models: {len(names)} cells, %0d known outputs compared, %0d differ\", "
                 "compared, failures);")
    lines.append("    if (failures == 0) $display(\"TEST PASSED\");")
    lines.append("    else $display(\"TEST FAILED\");")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


SV_TOKEN = re.compile(r"\d+'[bBhHdDoO][0-9a-fA-FxXzZ?_]+|[A-Za-z_][\w$]*|\s+|.")
CONNECTION = re.compile(r"^\s*\.([A-Za-z_]\w*)\((.*)\),?\s*$")
ATTRIBUTE = re.compile(r"^\s*\(\*.*\*\)\s*$")


class Inliner:
    """Replace the standard cell instances of a netlist with their models' statements."""

    # Verilator takes far longer than linear time to inline hundreds of thousands of cell instances
    # (about 40 s for 57,000 cells, 4.5 s for 25,000), so each cell becomes statements of its unit instead

    def __init__(self, cells):
        self.templates = {}
        self.inputs = {}
        for name, cell in cells.items():
            self.templates[name] = cell_template(cell)
            self.inputs[name] = {group.args[0] for group in cell.groups
                                 if group.kind == "pin" and group.attrs.get("direction") == "input"}
        self.count = 0

    def expand(self, kind, connections, where):
        ports, locals_, body = self.templates[kind]
        self.count += 1
        tag = f"kh_cell{self.count}"
        mapping = {}
        unconnected = set()
        for pin, net in connections.items():
            if net:
                mapping[pin] = net + " "
            elif pin in self.inputs[kind]:
                raise ModelError(f"{where}: input {pin} of {kind} is unconnected")
            else:
                unconnected.add(pin)
        for pin in self.inputs[kind]:
            if pin not in mapping:
                raise ModelError(f"{where}: input {pin} of {kind} is unconnected")
        for port in ports:
            pin = port.split()[-1]
            if pin not in connections:
                unconnected.add(pin)
        for local in locals_:
            mapping[local] = f"{tag}_{local}"
        lines = [f"  logic {tag}_{local};" for local in locals_]
        for line in body:
            target = re.match(r"\s*assign (\w+) =", line)
            if target and target.group(1) in unconnected:
                continue
            lines.append("".join(mapping.get(token, token) for token in SV_TOKEN.findall(line)))
        return lines

    def rewrite(self, source, target):
        with open(source, errors="replace") as handle, open(target, "w") as out:
            out.write(f"// {source.rsplit('/', 1)[-1]} with its standard cells written as statements by lib_models.py\n")
            lines = iter(handle)
            number = 0
            for line in lines:
                number += 1
                if ATTRIBUTE.match(line):
                    continue
                match = INSTANCE.match(line)
                if not match or match.group(1) not in self.templates:
                    out.write(line)
                    continue
                where = f"{source}:{number}"
                connections = {}
                for line in lines:
                    number += 1
                    if line.strip() == ");":
                        break
                    connection = CONNECTION.match(line)
                    if not connection:
                        raise ModelError(f"{source}:{number}: cannot read connection '{line.strip()}'")
                    connections[connection.group(1)] = connection.group(2).strip()
                else:
                    raise ModelError(f"{where}: instance not closed")
                out.write(f"  // {match.group(1)} {match.group(2)}\n")
                out.write("\n".join(self.expand(match.group(1), connections, where)) + "\n")


def scan_sources(paths):
    """Return (defined modules, instantiated module types) of Verilog files."""
    defined, used = set(), set()
    for path in paths:
        with open(path, errors="replace") as handle:
            for line in handle:
                match = MODULE.match(line)
                if match:
                    defined.add(match.group(1))
                    continue
                match = INSTANCE.match(line)
                if match and match.group(1) not in KEYWORDS:
                    used.add(match.group(1))
    return defined, used


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", required=True, help="model file to write")
    parser.add_argument("--lib", action="append", required=True, help="Liberty file (.lib or .lib.gz)")
    parser.add_argument("--models", action="append", default=[], help="Verilog file with other models")
    parser.add_argument("--bench", help="also write a testbench that compares the models with the PDK's")
    parser.add_argument("--inline", help="folder for copies of the netlist files with the cells as statements, "
                        "listed in its netlists.f")
    parser.add_argument("netlists", nargs="+", help="netlist files")
    args = parser.parse_args()

    # Find the cells that the netlist uses
    print(f"lib_models: scanning {len(args.netlists)} netlist files", flush=True)
    defined, used = scan_sources(args.netlists)
    others, _ = scan_sources(args.models)
    wanted = used - defined - others
    print(f"lib_models: {len(wanted)} cell types to model", flush=True)

    # Read the cells from Liberty
    cells = {}
    for path in args.lib:
        found = parse_liberty(path, wanted)
        print(f"lib_models: {path.rsplit('/', 1)[-1]}: {len(found)} of the cells", flush=True)
        for name, cell in found.items():
            if name in cells:
                raise ModelError(f"cell {name} is described in two Liberty files")
            cells[name] = cell
    missing = sorted(wanted - set(cells))
    if missing:
        raise ModelError(f"no Liberty description for {len(missing)} cells: {' '.join(missing)}")

    # Write one model per cell
    with open(args.out, "w") as out:
        out.write("// Functional models of the standard cells, generated by dv/gates/lib_models.py from\n")
        out.write("// " + " ".join(path.rsplit("/", 1)[-1] for path in args.lib) + "\n\n")
        out.write("// verilator lint_off UNUSEDSIGNAL\n\n")
        for name in sorted(wanted):
            out.write(model_cell(cells[name]) + "\n")
    print(f"lib_models: wrote {len(wanted)} models to {args.out}", flush=True)
    if args.bench:
        write_bench(args.bench, cells, sorted(wanted))
        print(f"lib_models: wrote the comparison with the PDK models to {args.bench}", flush=True)
    if args.inline:
        os.makedirs(args.inline, exist_ok=True)
        inliner = Inliner({name: cells[name] for name in wanted})
        written = []
        for index, path in enumerate(args.netlists):
            parts = path.split("/")
            label = parts[-3] if len(parts) >= 3 and parts[-1] == "1_2_yosys.v" else parts[-1].rsplit(".", 1)[0]
            target = os.path.join(args.inline, f"{index:02d}_{label}.v")
            inliner.rewrite(path, target)
            written.append(os.path.abspath(target))
        with open(os.path.join(args.inline, "netlists.f"), "w") as out:
            out.write("\n".join(written) + "\n")
        print(f"lib_models: wrote {inliner.count} cells as statements to {args.inline}", flush=True)


if __name__ == "__main__":
    try:
        main()
    except (ModelError, OSError) as error:
        print(f"lib_models: error: {error}", file=sys.stderr)
        sys.exit(1)
