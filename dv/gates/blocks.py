#!/usr/bin/env python3
import argparse
import os
import re
import sys

INSTANCE = re.compile(r"^\s*(\\?\S+)\s+\\?\S+\s*\(", re.M)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--split", required=True, help="folder of split.py with the flattened modules")
    parser.add_argument("--obj", required=True, help="folder of the Verilator outputs, one per block")
    parser.add_argument("--output", required=True)
    parser.add_argument("blocks", nargs="*")
    args = parser.parse_args()

    files = {}
    for number in open(os.path.join(args.split, "modules.txt")).read().split():
        name = open(os.path.join(args.split, number + ".name")).read().strip()
        files[name] = os.path.abspath(os.path.join(args.split, number + ".flat.v"))
    children = {}
    for name, path in files.items():
        children[name] = sorted({match.group(1) for match in INSTANCE.finditer(open(path).read())
                                 if match.group(1) in files and match.group(1) != name})
    blocks = [block for block in args.blocks if block in files]

    # a block takes the modules below it down to the next blocks, which it reads as wrappers
    def subtree(root):
        modules, inner = [], set()
        stack = [root]
        while stack:
            name = stack.pop()
            if name in modules:
                continue
            modules.append(name)
            for child in children[name]:
                if child in blocks:
                    inner.add(child)
                else:
                    stack.append(child)
        return modules, sorted(inner)

    def wrapper(block):
        return os.path.abspath(os.path.join(args.obj, block, block + ".sv"))

    os.makedirs(args.output, exist_ok=True)
    claimed = set()
    inner_of = {}
    for block in blocks:
        modules, inner = subtree(block)
        claimed.update(modules)
        inner_of[block] = inner
        with open(os.path.join(args.output, block + ".f"), "w") as listing:
            listing.write("\n".join([files[name] for name in modules] + [wrapper(name) for name in inner]) + "\n")

    # the rest is verilated with the top, and reads every block that it instantiates
    rest = [name for name in files if name not in claimed]
    used = sorted({child for name in rest for child in children[name] if child in blocks} |
                  {block for block in blocks if not any(block in children[name] for name in files)})
    with open(os.path.join(args.output, "top.f"), "w") as listing:
        listing.write("\n".join([files[name] for name in rest] + [wrapper(name) for name in used]) + "\n")

    # children are verilated first, and a static library comes before the ones it calls
    order = []

    def visit(block):
        if block not in order:
            for inner in inner_of[block]:
                visit(inner)
            order.append(block)
    for block in blocks:
        visit(block)
    if len(order) != len(blocks):
        sys.exit("blocks: a block contains itself")
    open(os.path.join(args.output, "order.txt"), "w").write("\n".join(order) + "\n")
    libraries = [os.path.abspath(os.path.join(args.obj, block, f"lib{block}.a")) for block in reversed(order)]
    open(os.path.join(args.output, "libraries.txt"), "w").write(" ".join(libraries) + "\n")
    for block in order:
        print(f"blocks: {block} {len(open(os.path.join(args.output, block + '.f')).read().split())} files"
              f"{', reads ' + ' '.join(inner_of[block]) if inner_of[block] else ''}")


if __name__ == "__main__":
    main()
