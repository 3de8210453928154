#!/usr/bin/env python3
import re
import sys

source, target, *modules = sys.argv[1:]
lines = open(source).read().split("\n")
output = []
skipping = False
start = re.compile(r"^\s*(" + "|".join(map(re.escape, modules)) + r")\s+#\($") if modules else None
for line in lines:
    if skipping:
        if line.lstrip().startswith(")"):
            output.append(prefix + line.lstrip()[1:].lstrip())
            skipping = False
        continue
    match = start.match(line) if start else None
    if match:
        prefix = line[:match.end(1)] + " "
        skipping = True
        continue
    output.append(line)
if skipping:
    sys.exit(f"{source}: unterminated parameter list")
open(target, "w").write("\n".join(output))
