#!/usr/bin/env python3
import argparse
import os
import re
import sys

MODULE = "jm_colred_col"
UPPER = "jm_colred_col_upper"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--output", required=True)
    parser.add_argument("--upper", help="netlist of the reduction column of the upper half")
    parser.add_argument("--first-upper", type=int, default=8)
    parser.add_argument("--expect", type=int, default=8)
    parser.add_argument("netlists", nargs="+")
    args = parser.parse_args()

    # instances of the column block whose generate index is in the upper half
    instance = re.compile(r"^(\s*)" + MODULE + r"(\s+)(\\\S*g_col\[(\d+)\]\S*)(\s*\()", re.M)
    moved = 0

    def retarget(match):
        nonlocal moved
        if int(match.group(4)) < args.first_upper:
            return match.group(0)
        moved += 1
        return match.group(1) + UPPER + match.group(2) + match.group(3) + match.group(5)

    parts = []
    for path in args.netlists:
        parts.append(instance.sub(retarget, open(path).read()) if args.upper else open(path).read())
    if args.upper:
        text = open(args.upper).read()
        text, count = re.subn(r"^module\s+" + MODULE + r"\s*\(", f"module {UPPER}(", text, flags=re.M)
        if count != 1:
            sys.exit(f"columns: {args.upper} does not define {MODULE} once")
        parts.append(text)
        if moved != args.expect:
            sys.exit(f"columns: {moved} columns of the upper half found, {args.expect} expected")
        print(f"columns: {moved} instances of {MODULE} use the upper-half netlist")
    with open(args.output + ".tmp", "w") as output:
        output.write("\n".join(parts))
    os.replace(args.output + ".tmp", args.output)


if __name__ == "__main__":
    main()
