#!/usr/bin/env python3
import argparse
import re
import sys

VALUE = re.compile(r"^(?:(\d+)?'s?([dhbo]))?([0-9a-fA-F_]+)$")
BASES = {"d": 10, "h": 16, "b": 2, "o": 8, None: 10}


def value_of(text):
    match = VALUE.match(text.strip())
    if not match:
        return None
    return int(match.group(3).replace("_", ""), BASES[match.group(2)])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("source")
    parser.add_argument("target")
    parser.add_argument("modules", nargs="*", help="black boxes whose parameter lists are removed")
    parser.add_argument("--rename", help="new name of the module of the netlist's top, as OLD=NEW")
    parser.add_argument("--variant", action="append", default=[],
                        help="MODULE=NEW:PARAM:LOW:HIGH, instances of MODULE with PARAM in LOW to HIGH "
                        "become instances of NEW")
    args = parser.parse_args()

    variants = {}
    for entry in args.variant:
        module, _, rule = entry.partition("=")
        new, param, low, high = rule.split(":")
        variants.setdefault(module, []).append((new, param, int(low), int(high)))

    text = open(args.source).read()
    if args.rename:
        old, new = args.rename.split("=")
        text, count = re.subn(r"^module\s+" + re.escape(old) + r"\s*\(", f"module {new}(", text, flags=re.M)
        if count != 1:
            sys.exit(f"{args.source}: module {old} is not defined exactly once")

    # each parameter list of a black-box instance is dropped, and the parameters pick the module
    output = []
    counts = {}
    params = None
    start = re.compile(r"^(\s*)(" + "|".join(map(re.escape, args.modules)) + r")\s+#\($") \
        if args.modules else None
    for line in text.split("\n"):
        if params is not None:
            if line.lstrip().startswith(")"):
                name = module
                for new, param, low, high in variants.get(module, []):
                    value = params.get(param)
                    if value is None and param in params.get("#text", ""):
                        sys.exit(f"{args.source}: cannot read {param} of an instance of {module}")
                    if value is not None and low <= value <= high:
                        name = new
                counts[name] = counts.get(name, 0) + 1
                output.append(indent + name + " " + line.lstrip()[1:].lstrip())
                params = None
            else:
                params["#text"] += line
                match = re.match(r"^\s*\.(\w+)\((.*)\),?\s*$", line)
                if match:
                    params[match.group(1)] = value_of(match.group(2))
            continue
        match = start.match(line) if start else None
        if match:
            indent, module = match.group(1), match.group(2)
            params = {"#text": ""}
            continue
        output.append(line)
    if params is not None:
        sys.exit(f"{args.source}: unterminated parameter list")
    for module in variants:
        for new, *_ in variants[module]:
            counts.setdefault(new, 0)
    for name in sorted(counts):
        print(f"strip_params: {counts[name]} instances of {name}")
    open(args.target, "w").write("\n".join(output))


if __name__ == "__main__":
    main()
