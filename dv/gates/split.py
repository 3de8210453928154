#!/usr/bin/env python3
import argparse
import os
import re
import sys

HEADER = re.compile(r"^module\s+(\\?\S+?)\s*\(", re.M)
PORT = re.compile(r"^\s*(input|output|inout)\b[^;]*;", re.M)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("netlist")
    args = parser.parse_args()

    text = open(args.netlist).read()
    starts = [match.start() for match in HEADER.finditer(text)]
    if not starts:
        sys.exit(f"split: no module in {args.netlist}")
    os.makedirs(args.dir, exist_ok=True)

    # one file per module, and the ports of every module as a black box for the others
    names = []
    stubs = []
    for number, start in enumerate(starts):
        end = text.index("endmodule", start) + len("endmodule")
        body = text[start:end]
        name = HEADER.match(body).group(1)
        header = body[:body.index(";") + 1]
        ports = "\n".join(match.group(0) for match in PORT.finditer(body))
        stubs.append(f"(* blackbox *)\n{header}\n{ports}\nendmodule\n")
        file_name = f"m{number}"
        names.append(file_name)
        open(os.path.join(args.dir, file_name + ".v"), "w").write(body + "\n")
        open(os.path.join(args.dir, file_name + ".name"), "w").write(name + "\n")
    open(os.path.join(args.dir, "stubs.v"), "w").write("\n".join(stubs))
    open(os.path.join(args.dir, "modules.txt"), "w").write("\n".join(names) + "\n")


if __name__ == "__main__":
    main()
