#!/usr/bin/env python3
import sys


def expand(path, files):
    with open(path) as handle:
        for line in handle:
            words = line.split("//")[0].split()
            if not words:
                continue
            if words[0] == "-f":
                expand(words[1], files)
            elif words[0].startswith(("+", "-")):
                sys.exit(f"{path}: unsupported option {words[0]}")
            else:
                files.extend(word for word in words if word not in files)


files = []
for argument in sys.argv[1:]:
    expand(argument, files)
print(" ".join(files))
