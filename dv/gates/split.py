#!/usr/bin/env python3
import argparse
import os
import re
import sys

HEADER = re.compile(r"^module\s+(\\?\S+?)\s*\(", re.M)
PORT = re.compile(r"^\s*(input|output|inout)\b[^;]*;", re.M)
PORT_NAME = re.compile(r"(\\?\S+)\s*;$")


def wrapper(header, ports, target):
    names = [PORT_NAME.search(port).group(1) for port in ports]
    connections = ",\n".join(f"    .{name}({name})" for name in names)
    return f"{header}\n" + "\n".join(ports) + f"\n  {target} u_rtl (\n{connections}\n  );\nendmodule\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--rtl", action="append", default=[],
                        help="regular expression of the modules left to the RTL")
    parser.add_argument("--wrap", action="append", default=[],
                        help="NAME=RTL instance: NAME becomes a wrapper around the RTL module")
    parser.add_argument("netlist")
    args = parser.parse_args()

    rtl = [re.compile(pattern) for pattern in args.rtl]
    wraps = dict(entry.split("=", 1) for entry in args.wrap)

    text = open(args.netlist).read()
    starts = [match.start() for match in HEADER.finditer(text)]
    if not starts:
        sys.exit(f"split: no module in {args.netlist}")
    os.makedirs(args.dir, exist_ok=True)

    # one file per module, and the ports of every module as a black box for the others
    names = []
    stubs = []
    wrappers = []
    for number, start in enumerate(starts):
        end = text.index("endmodule", start) + len("endmodule")
        body = text[start:end]
        name = HEADER.match(body).group(1)
        header = body[:body.index(";") + 1]
        ports = [match.group(0).strip() for match in PORT.finditer(body)]
        stubs.append("(* blackbox *)\n" + header + "\n" + "\n".join(ports) + "\nendmodule\n")
        if name in wraps:
            wrappers.append(wrapper(header, ports, wraps.pop(name)))
            continue
        if any(pattern.search(name) for pattern in rtl):
            continue
        file_name = f"m{number}"
        names.append(file_name)
        open(os.path.join(args.dir, file_name + ".v"), "w").write(body + "\n")
        open(os.path.join(args.dir, file_name + ".name"), "w").write(name + "\n")
    if wraps:
        sys.exit(f"split: {', '.join(wraps)} not in {args.netlist}")
    open(os.path.join(args.dir, "stubs.v"), "w").write("\n".join(stubs))
    open(os.path.join(args.dir, "modules.txt"), "w").write("\n".join(names) + "\n")
    open(os.path.join(args.dir, "wrappers.sv"), "w").write("\n".join(wrappers))


if __name__ == "__main__":
    main()
