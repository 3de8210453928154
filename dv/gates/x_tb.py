#!/usr/bin/env python3
import argparse
import json
import re
import subprocess
import sys
import tempfile

CONTROL = re.compile(
    r"(valid|ready|irq|error|cause|idle|busy|halted|abort|aborting|done|enable|int_set|(^|_)we)$")
DIRECTIONS = {"In": "input", "Out": "output"}
INTEGER_WIDTHS = {"int": 32, "integer": 32, "shortint": 16, "longint": 64, "byte": 8}


def index_nodes(node, index):
    if isinstance(node, dict):
        if "addr" in node:
            index.setdefault(node["addr"], node)
        for value in node.values():
            index_nodes(value, index)
    elif isinstance(node, list):
        for value in node:
            index_nodes(value, index)


class Types:
    def __init__(self, index):
        self.index = index

    def resolve(self, kind):
        # a type met before is written as "<addr> <name>"
        while True:
            if isinstance(kind, str):
                addr = int(kind.split()[0])
                if addr not in self.index:
                    sys.exit(f"x_tb: type {kind} not in the AST dump")
                kind = self.index[addr]
            elif kind.get("kind") == "TypeAlias":
                kind = kind["target"]
            else:
                return kind

    def width(self, kind):
        kind = self.resolve(kind)
        name = kind["kind"]
        if name == "ScalarType":
            return 1
        if name == "PredefinedIntegerType":
            return INTEGER_WIDTHS[kind["name"]]
        if name == "EnumType":
            return self.width(kind["baseType"])
        if name == "PackedArrayType":
            left, right = range_of(kind)
            return (abs(left - right) + 1) * self.width(kind["elementType"])
        if name == "PackedStructType":
            return max(member["bitOffset"] + self.width(member["type"]) for member in kind["members"])
        sys.exit(f"x_tb: port type {name} is not handled")

    # leaves as (path, lsb, width, leaf name, qualified), a vector of scalars being one leaf.
    # A leaf is qualified when a struct around it has a valid field that is not the leaf
    def leaves(self, kind, path, name, lsb, qualified=False):
        kind = self.resolve(kind)
        if kind["kind"] == "PackedStructType":
            names = [member["name"] for member in kind["members"]]
            for member in kind["members"]:
                inner = qualified or ("valid" in names and member["name"] != "valid")
                yield from self.leaves(member["type"], f"{path}.{member['name']}", member["name"],
                                       lsb + member["bitOffset"], inner)
        elif kind["kind"] == "PackedArrayType" and self.resolve(kind["elementType"])["kind"] in (
                "PackedStructType", "PackedArrayType"):
            left, right = range_of(kind)
            element = self.width(kind["elementType"])
            for position in range(min(left, right), max(left, right) + 1):
                offset = position - right if left >= right else right - position
                yield from self.leaves(kind["elementType"], f"{path}[{position}]", name,
                                       lsb + offset * element, qualified)
        else:
            yield path, lsb, self.width(kind), name, qualified


def range_of(kind):
    match = re.fullmatch(r"\[(-?\d+):(-?\d+)\]", kind["range"])
    return int(match.group(1)), int(match.group(2))


def rtl_ports(slang, module, params, sources):
    params = params.split()
    if len(params) % 2:
        sys.exit(f"x_tb: odd parameter list '{' '.join(params)}'")
    command = [slang, "-q", "--top", module, *sources]
    for name, value in zip(params[::2], params[1::2]):
        command += ["-G", f"{name}={value}"]
    with tempfile.NamedTemporaryFile(suffix=".json") as dump:
        command += ["--ast-json", dump.name, "--ast-json-detailed-types"]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            sys.exit(f"x_tb: slang failed on {module}\n{result.stdout}{result.stderr}")
        design = json.load(open(dump.name))["design"]
    index = {}
    index_nodes(design, index)
    tops = [member for member in design["members"]
            if member.get("kind") == "Instance" and member["name"] == module]
    if len(tops) != 1:
        sys.exit(f"x_tb: no single top instance {module}")
    ports = [member for member in tops[0]["body"]["members"] if member.get("kind") == "Port"]
    return Types(index), ports


def netlist_ports(path, module):
    text = open(path).read()
    match = re.search(r"^module\s+" + re.escape(module) + r"\s*\((.*?)^endmodule", text, re.S | re.M)
    if not match:
        sys.exit(f"x_tb: module {module} not found in {path}")
    ports = {}
    for direction, high, low, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?\\?([A-Za-z_][\w$]*)\s*;", match.group(1), re.M):
        if high and int(low) != 0:
            sys.exit(f"x_tb: port {name} of {module} does not start at bit 0")
        ports[name] = (direction, int(high) + 1 if high else 1)
    return ports


class Port:
    """one port of the RTL with its leaves sorted into control, payload and the rest"""

    def __init__(self, types, port, names, control, fixed):
        self.name = port["name"]
        self.direction = DIRECTIONS.get(port["direction"], port["direction"].lower())
        self.width = types.width(port["type"])
        self.controls = []
        self.payload = 0
        # a port beside one of its own direction named <prefix>_valid is its payload, as
        # array_pe_wt_data is that of array_pe_wt_valid
        words = self.name.split("_")
        beside = any(names.get("_".join(words[:count]) + "_valid") == self.direction and
                     "_".join(words[:count]) + "_valid" != self.name for count in range(1, len(words) + 1))
        for path, lsb, bits, leaf, qualified in types.leaves(port["type"], self.name, self.name, 0):
            is_control = bool(control.search(leaf))
            if is_control and not (f"{self.name}_valid" in names and path != self.name):
                self.controls.append((path, lsb, bits))
            if self.name not in fixed and not is_control and (qualified or beside):
                self.payload |= ((1 << bits) - 1) << lsb

    def mask(self, value):
        return f"{self.width}'h{value:x}"

    def control_mask(self):
        value = 0
        for _, lsb, bits in self.controls:
            value |= ((1 << bits) - 1) << lsb
        return value


def ports_of(types, ports, control, fixed):
    names = {port["name"]: DIRECTIONS.get(port["direction"]) for port in ports}
    return [Port(types, port, names, control, fixed) for port in ports]


def stub(module, ports):
    """a black-box child of a cut netlist, driven from the testbench"""
    lines = [f"module {module} ({', '.join(port.name for port in ports)});"]
    for port in ports:
        lines.append(f"  {port.direction} [{port.width - 1}:0] {port.name};")
    lines.append("")
    for port in ports:
        if port.direction == "output":
            # control bits are known from the release of reset, as the child's own check
            # shows, and every other bit stays X
            unknown = f"{{{port.width}{{1'bx}}}}"
            lines.append(f"  assign {port.name} = jm_x_tb.check ? {unknown} & ~{port.mask(port.control_mask())}"
                         f" : {unknown};")
    for number, port in enumerate(ports):
        if port.direction != "input" or port.name == "clk":
            continue
        known = ((1 << port.width) - 1) & ~port.payload
        if not known:
            continue
        lines += [f"  reg seen_{number} = 1'b0;",
                  "  always @(negedge jm_x_tb.clk) begin",
                  f"    if (jm_x_tb.check && !seen_{number} && ^({port.name} & {port.mask(known)}) === 1'bx) begin",
                  f"      seen_{number} = 1'b1;",
                  "      jm_x_tb.errors = jm_x_tb.errors + 1;",
                  f"      $display(\"ERROR cycle %0d: %m.{port.name} is %b\", jm_x_tb.cycle, {port.name});",
                  "    end",
                  "  end"]
    lines += ["endmodule", ""]
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--module", required=True)
    parser.add_argument("--params", default="")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--netlist-module", help="module name in the netlist, if not that of the RTL")
    parser.add_argument("--name", required=True)
    parser.add_argument("--reset-cycles", type=int, default=8)
    parser.add_argument("--cycles", type=int, default=400)
    parser.add_argument("--slang", default="slang")
    parser.add_argument("--reset", default="rst_n")
    parser.add_argument("--control", default=CONTROL.pattern)
    parser.add_argument("--cut", action="append", default=[],
                        help="MODULE or MODULE|PARAMS, a black-box child replaced by a stub")
    parser.add_argument("--inputs", help="file listing how every input is driven")
    parser.add_argument("--output", required=True)
    parser.add_argument("sources", nargs="+")
    args = parser.parse_args()

    control = re.compile(args.control)
    reset = args.reset
    fixed = ("clk", reset)
    types, rtl = rtl_ports(args.slang, args.module, args.params, args.sources)
    netlist_module = args.netlist_module or args.module
    gates = netlist_ports(args.netlist, netlist_module)
    names = [port["name"] for port in rtl]
    if set(names) != set(gates):
        sys.exit(f"x_tb: ports differ between RTL and netlist of {args.module}: "
                 f"{sorted(set(names) ^ set(gates))}")
    if "clk" not in gates or reset not in gates:
        sys.exit(f"x_tb: {args.module} has no clk or {reset} port")
    ports = ports_of(types, rtl, control, fixed)
    for port in ports:
        if port.width != gates[port.name][1]:
            sys.exit(f"x_tb: port {port.name} is {gates[port.name][1]} bits in the netlist, "
                     f"{port.width} in the RTL")

    lines = ["module jm_x_tb;", "", "  reg clk = 1'b0;", f"  reg {reset};", "  reg check = 1'b0;",
             "  integer errors = 0;", "  integer cycle = 0;", ""]
    controls = []
    listing = []
    for port in ports:
        if port.direction == "input" and port.name not in fixed:
            # payload bits are X throughout, every other input bit is 0
            lines.append(f"  wire [{port.width - 1}:0] {port.name} = {{{port.width}{{1'bx}}}} & "
                         f"{port.mask(port.payload)};")
            full = (1 << port.width) - 1
            drive = "X" if port.payload == full else "0" if not port.payload else "X on payload, 0"
            listing.append(f"{port.name} {port.width} {drive}")
        elif port.direction == "output":
            lines.append(f"  wire [{port.width - 1}:0] {port.name};")
            controls += [(path, port.name, lsb, bits) for path, lsb, bits in port.controls]
    if not controls:
        sys.exit(f"x_tb: {args.module} has no control output")

    lines += ["", f"  {netlist_module} u_dut ("]
    lines.append(",\n".join(f"      .{name}({name})" for name in names))
    lines += ["  );", "", "  always #5 clk = !clk;", "", "  always @(posedge clk) cycle <= cycle + 1;", ""]

    # one flag per output, so that a bit stuck at X is reported once
    for number, (path, name, lsb, bits) in enumerate(controls):
        select = f"{name}[{lsb + bits - 1}:{lsb}]" if bits > 1 else f"{name}[{lsb}]"
        lines += [f"  reg seen_{number} = 1'b0;",
                  "  always @(negedge clk) begin",
                  f"    if (check && !seen_{number} && ^{select} === 1'bx) begin",
                  f"      seen_{number} = 1'b1;",
                  "      errors = errors + 1;",
                  f"      $display(\"ERROR cycle %0d: {path} is %b\", cycle, {select});",
                  "    end",
                  "  end", ""]

    lines += ["  initial begin",
              f"    {reset} = 1'bx;",
              f"    #1 {reset} = 1'b0;",
              f"    repeat ({args.reset_cycles}) @(posedge clk);",
              f"    #1 {reset} = 1'b1;",
              "    check = 1'b1;",
              f"    repeat ({args.cycles}) @(posedge clk);",
              "    @(negedge clk);",
              "    if (errors == 0)",
              f"      $display(\"PASS gates_x {args.name} outputs={len(controls)} cycles={args.cycles}\");",
              "    else",
              f"      $display(\"FAIL gates_x {args.name} errors=%0d of {len(controls)} outputs\", errors);",
              "    $finish;",
              "  end", "", "endmodule", ""]

    for entry in args.cut:
        module, _, params = entry.partition("|")
        child_types, child_rtl = rtl_ports(args.slang, module, params, args.sources)
        child = ports_of(child_types, child_rtl, control, fixed)
        lines += [""] + stub(module, child)
        for port in child:
            listing.append(f"{module}.{port.name} {port.width} {port.direction} stub, "
                           f"{len(port.controls)} control leaves, payload {port.payload:x}")

    open(args.output, "w").write("\n".join(lines))
    if args.inputs:
        open(args.inputs, "w").write("\n".join(listing) + "\n")


if __name__ == "__main__":
    main()
