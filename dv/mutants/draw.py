#!/usr/bin/env python3
"""Draw mutant lines from the RTL with shuf and append rows to the table."""

import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + 1", " + 2"),
    (" - 1", " - 2"),
    ("~", ""),
    ("!", ""),
    (" & ", " | "),
    (" | ", " & "),
]

SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|parameter|localparam|typedef|`)")

FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]


def candidates(path):
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if SKIP.match(text):
            continue
        for old, new in OPERATORS:
            if old in text and not (old == "!" and "!=" in text):
                rows.append((number, text, old, new))
                break
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True, help="unit:kind:test,... for example cmd:control:test-top")
    parser.add_argument("--count", type=int, required=True, help="lines to draw per kind")
    parser.add_argument("--seed", required=True)
    parser.add_argument("--table", default="dv/mutants/table.csv")
    parser.add_argument("--files", default="", help="comma-separated RTL files to draw from, empty for every file of the units")
    args = parser.parse_args()
    files = set(filter(None, args.files.split(",")))

    table = Path(args.table)
    existing = list(csv.DictReader(table.open())) if table.exists() else []
    taken = {(row["file"], row["line"]) for row in existing}
    next_id = 1 + max((int(row["id"]) for row in existing), default=0)

    pool = {}
    for spec in args.units.split(","):
        unit, kind, test = spec.split(":")
        for path in sorted(Path("rtl", unit).glob("*.sv")):
            if files and str(path) not in files:
                continue
            for number, text, old, new in candidates(path):
                if (str(path), str(number)) not in taken:
                    pool.setdefault(kind, []).append(
                        "\t".join([unit, kind, str(path), str(number), old, new, test]))

    random_source = Path("build/mutants/random_source")
    random_source.parent.mkdir(parents=True, exist_ok=True)
    random_source.write_bytes((args.seed.encode() * 4096)[:1 << 16])

    rows = list(existing)
    for kind in sorted(pool):
        drawn = subprocess.run(
            ["shuf", "-n", str(args.count), f"--random-source={random_source}"],
            input="\n".join(pool[kind]) + "\n", capture_output=True, text=True, check=True).stdout
        for entry in drawn.splitlines():
            unit, kind, path, number, old, new, test = entry.split("\t")
            line = Path(path).read_text().splitlines()[int(number) - 1]
            rows.append(dict(id=next_id, unit=unit, kind=kind, file=path, line=number,
                             old=line.strip(), new=line.replace(old, new, 1).strip(), test=test))
            next_id += 1

    with table.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows) - len(existing)} rows added, {len(rows)} in the table")


if __name__ == "__main__":
    sys.exit(main())
