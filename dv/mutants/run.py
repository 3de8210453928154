#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""

import argparse
import csv
import shutil
import subprocess
import sys
from pathlib import Path

COPIED = ["Makefile", "rtl", "dv", "syn", "sw"]


def apply(tree, row):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run(tree, target, timeout, log):
    with log.open("a") as handle:
        try:
            result = subprocess.run(["make", "-C", str(tree), target], stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return None
    return result.returncode


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.csv")
    parser.add_argument("--units", default="", help="comma-separated units to run, empty for all")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per mutant")
    args = parser.parse_args()

    rows = list(csv.DictReader(open(args.table)))
    units = set(filter(None, args.units.split(",")))
    rows = [row for row in rows if not units or row["unit"] in units]
    if not rows:
        print("no mutants selected")
        return 1

    work = Path("build/mutants")
    failures = 0
    print(f"{'id':>3} {'unit':8} {'test':16} result")
    for row in rows:
        tree = work / f"m{row['id']}"
        shutil.rmtree(tree, ignore_errors=True)
        tree.mkdir(parents=True)
        for name in COPIED:
            source = Path(name)
            if source.is_dir():
                shutil.copytree(source, tree / name)
            elif source.exists():
                shutil.copy2(source, tree / name)
        log = tree / "mutant.log"

        if not apply(tree, row):
            result = "line gone"
        else:
            test = row["test"]
            built = run(tree, test.replace("test-", "build-", 1), args.timeout, log)
            if built is None:
                result = "build time-out"
            elif built != 0:
                result = "no build"
            else:
                status = run(tree, test, args.timeout, log)
                if status is None:
                    result = "time-out (not a kill)"
                elif status != 0:
                    result = "killed"
                else:
                    result = "survived"
        if result != "killed":
            failures += 1
        print(f"{row['id']:>3} {row['unit']:8} {row['test']:16} {result}", flush=True)

    print(f"{len(rows) - failures} of {len(rows)} killed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
