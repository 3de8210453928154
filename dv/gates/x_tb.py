#!/usr/bin/env python3
import argparse
import json
import re
import subprocess
import sys
import tempfile

CONTROL = re.compile(
    r"(valid|ready|irq|error|cause|idle|busy|halted|abort|aborting|done|enable|int_set|(^|_)we)$")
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

    # leaves as (path, lsb, width, leaf name), a vector of scalars being one leaf
    def leaves(self, kind, path, name, lsb):
        kind = self.resolve(kind)
        if kind["kind"] == "PackedStructType":
            for member in kind["members"]:
                yield from self.leaves(member["type"], f"{path}.{member['name']}", member["name"],
                                       lsb + member["bitOffset"])
        elif kind["kind"] == "PackedArrayType" and self.resolve(kind["elementType"])["kind"] in (
                "PackedStructType", "PackedArrayType"):
            left, right = range_of(kind)
            element = self.width(kind["elementType"])
            for position in range(min(left, right), max(left, right) + 1):
                offset = position - right if left >= right else right - position
                yield from self.leaves(kind["elementType"], f"{path}[{position}]", name,
                                       lsb + offset * element)
        else:
            yield path, lsb, self.width(kind), name


def range_of(kind):
    match = re.fullmatch(r"\[(-?\d+):(-?\d+)\]", kind["range"])
    return int(match.group(1)), int(match.group(2))


def rtl_ports(args):
    params = args.params.split()
    if len(params) % 2:
        sys.exit(f"x_tb: odd parameter list '{args.params}'")
    command = [args.slang, "-q", "--top", args.module, *args.sources]
    for name, value in zip(params[::2], params[1::2]):
        command += ["-G", f"{name}={value}"]
    with tempfile.NamedTemporaryFile(suffix=".json") as dump:
        command += ["--ast-json", dump.name, "--ast-json-detailed-types"]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            sys.exit(f"x_tb: slang failed on {args.module}\n{result.stdout}{result.stderr}")
        design = json.load(open(dump.name))["design"]
    index = {}
    index_nodes(design, index)
    tops = [member for member in design["members"]
            if member.get("kind") == "Instance" and member["name"] == args.module]
    if len(tops) != 1:
        sys.exit(f"x_tb: no single top instance {args.module}")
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
    parser.add_argument("--output", required=True)
    parser.add_argument("sources", nargs="+")
    args = parser.parse_args()

    types, ports = rtl_ports(args)
    netlist_module = args.netlist_module or args.module
    gates = netlist_ports(args.netlist, netlist_module)
    names = [port["name"] for port in ports]
    if set(names) != set(gates):
        sys.exit(f"x_tb: ports differ between RTL and netlist of {args.module}: "
                 f"{sorted(set(names) ^ set(gates))}")
    if "clk" not in gates or args.reset not in gates:
        sys.exit(f"x_tb: {args.module} has no clk or {args.reset} port")
    control = re.compile(args.control)

    reset = args.reset
    lines = ["module jm_x_tb;", "", "  reg clk = 1'b0;", f"  reg {reset};", "  reg check = 1'b0;",
             "  integer errors = 0;", "  integer cycle = 0;", ""]
    controls = []
    for port in ports:
        name = port["name"]
        direction, width = gates[name]
        if types.width(port["type"]) != width:
            sys.exit(f"x_tb: port {name} is {width} bits in the netlist, "
                     f"{types.width(port['type'])} in the RTL")
        if direction == "input" and name not in ("clk", reset):
            lines.append(f"  reg [{width - 1}:0] {name} = '0;")
        elif direction == "output":
            lines.append(f"  wire [{width - 1}:0] {name};")
            # a payload is qualified by a valid port of its own, so only its valid is checked
            payload = f"{name}_valid" in gates
            for path, lsb, bits, leaf in types.leaves(port["type"], name, name, 0):
                if control.search(leaf) and not (payload and path != name):
                    controls.append((path, name, lsb, bits))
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
    open(args.output, "w").write("\n".join(lines))


if __name__ == "__main__":
    main()
