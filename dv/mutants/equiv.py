#!/usr/bin/env python3
"""Prove surviving mutants equivalent to the product with the Yosys equivalence checker."""

import argparse
import csv
import re
import shutil
import subprocess
import sys
from collections import Counter
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from run import apply, reasons

COPIED = ["rtl", "syn"]


def elaborate(tree, row, log):
    parameters = " ".join(f"-G {item}" for item in row["parameters"].split() if item)
    script = (f"read_slang {row['sources']} --top {row['top']} {parameters}; "
              f"hierarchy -top {row['top']}; proc; flatten; opt_clean; async2sync; "
              f"rename {row['top']} design; write_rtlil design.il")
    with log.open("w") as handle:
        result = subprocess.run(["yosys", "-q", "-p", script], cwd=tree, stdout=handle,
                                stderr=subprocess.STDOUT)
    return result.returncode == 0


def sequential(work, timeout):
    # both sides as and-inverter graphs from the same initial state, compared by ABC's dsec
    script = ("read_rtlil design.il; hierarchy -top design; flatten; opt; memory_map; opt; "
              "techmap; opt; setundef -zero -init; dffunmap; aigmap; opt_clean; "
              "write_aiger -zinit design.aig")
    for side in ("gold", "gate"):
        with (work / f"{side}-aig.log").open("w") as handle:
            if subprocess.run(["yosys", "-q", "-p", script], cwd=work / side, stdout=handle,
                              stderr=subprocess.STDOUT).returncode != 0:
                return f"{side} does not map"
    log = work / "dsec.log"
    try:
        with log.open("w") as handle:
            subprocess.run(["yosys-abc", "-c", "dsec gold/design.aig gate/design.aig"], cwd=work,
                           stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out (not proved)"
    if "Networks are equivalent" in log.read_text(errors="replace"):
        return "proved equivalent"
    return "not proved"


def reachable(work, timeout):
    # a miter of both sides from the same initial state, whose output ABC's pdr proves never rises
    script = ("read_rtlil gold/design.il; rename design gold; "
              "read_rtlil gate/design.il; rename design gate; "
              "miter -equiv -flatten gold gate miter; hierarchy -top miter; "
              "flatten; opt_clean; memory_map; techmap; setundef -zero -init; dffunmap; aigmap; "
              "opt_clean; write_aiger -zinit miter.aig")
    with (work / "miter.log").open("w") as handle:
        if subprocess.run(["yosys", "-q", "-p", script], cwd=work, stdout=handle,
                          stderr=subprocess.STDOUT).returncode != 0:
            return "miter does not map"
    log = work / "pdr.log"
    try:
        with log.open("w") as handle:
            subprocess.run(["yosys-abc", "-c", "read_aiger miter.aig; pdr; print_status"], cwd=work,
                           stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out (not proved)"
    if "Property proved" in log.read_text(errors="replace"):
        return "proved equivalent"
    return "not proved"


def inductive(work, row, mutated, timeout):
    # the mutated module, renamed, runs beside the clean one in a harness that states the invariant
    harness = Path(row["harness"]).resolve()
    text = (work / "gate" / mutated).read_text()
    module = re.search(r"^module (\w+)", text, flags=re.M).group(1)
    (work / "mutant.sv").write_text(
        re.sub(rf"^module {module}\b", f"module {module}_mutant", text, flags=re.M))
    sources = [(work / "gold" / name).resolve() for name in row["sources"].split()]
    files = sources + [(work / "mutant.sv").resolve()]

    # a line below the compared module also takes a renamed copy of that module around it
    if module != row["top"]:
        top = next(path for path in sources
                   if re.search(rf"^module {row['top']}\b", path.read_text(), flags=re.M))
        text = re.sub(rf"^module {row['top']}\b", f"module {row['top']}_mutant",
                      top.read_text(), flags=re.M)
        (work / "mutant_top.sv").write_text(re.sub(rf"\b{module}\b", f"{module}_mutant", text))
        files.append((work / "mutant_top.sv").resolve())
    files.append(harness)
    parameters = " ".join(f"-G {item}" for item in row["parameters"].split() if item)
    (work / "induct.sby").write_text(
        "[options]\nmode prove\ndepth 1\n\n[engines]\nsmtbmc --nopresat boolector\n\n[script]\n"
        f"read_slang {' '.join(path.name for path in files)} --top {harness.stem} {parameters}\n"
        f"prep -top {harness.stem}\nmemory_map\nopt_clean\n\n[files]\n"
        + "".join(f"{path}\n" for path in files))
    log = work / "induct.log"
    try:
        with log.open("w") as handle:
            subprocess.run(["sby", "-f", "induct.sby", "-d", "induct"], cwd=work, stdout=handle,
                           stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "time-out (not proved)"
    if "DONE (PASS" in log.read_text(errors="replace"):
        return "proved equivalent"
    return "not proved"


def prove(row, timeout):
    work = Path("build/mutants/equiv") / row["name"]
    shutil.rmtree(work, ignore_errors=True)
    for side in ("gold", "gate"):
        for name in COPIED:
            shutil.copytree(name, work / side / name)
    table = {entry["id"]: entry for entry in csv.DictReader(open("dv/mutants/table.csv"))}
    if row["id"] not in table or not apply(work / "gate", table[row["id"]]):
        return row, "line gone"
    if row["method"] == "induct":
        return row, inductive(work, row, table[row["id"]]["file"], timeout)

    for side in ("gold", "gate"):
        if not elaborate(work / side, row, work / f"{side}.log"):
            return row, f"{side} does not elaborate"

    if row["method"] == "dsec":
        return row, sequential(work, timeout)
    if row["method"] == "pdr":
        return row, reachable(work, timeout)

    # the mutated register itself differs, so only what it drives is compared
    unmatched = work / "unmatched.txt"
    unmatched.write_text("\n".join(row["unmatched"].split()) + "\n")
    script = ("read_rtlil gold/design.il; rename design gold; "
              "read_rtlil gate/design.il; rename design gate; "
              f"equiv_make -blacklist {unmatched.name} gold gate equiv; hierarchy -top equiv; "
              "equiv_simple -seq 2; equiv_induct; equiv_status -assert")
    log = work / "equiv.log"
    try:
        with log.open("w") as handle:
            result = subprocess.run(["yosys", "-p", script], cwd=work, stdout=handle,
                                    stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "time-out (not proved)"
    text = log.read_text(errors="replace")
    if result.returncode == 0 and "Equivalence successfully proven!" in text:
        return row, "proved equivalent"
    return row, "not proved"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default="dv/mutants/equivalent.csv")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--pending", default="dv/mutants/pending.txt")
    args = parser.parse_args()

    pending = reasons(args.pending)
    rows = list(csv.DictReader(open(args.list)))
    for row in rows:
        if row["id"] in pending:
            print(f"{row['id']:>3} {row['top']:18} not run (pending, see pending.txt)", flush=True)
    rows = [row for row in rows if row["id"] not in pending]
    if not rows:
        print("no mutants to prove")
        return 1

    # a row proved in several configurations of its module names each by its parameters
    counts = Counter(row["id"] for row in rows)
    seen = Counter()
    for row in rows:
        seen[row["id"]] += 1
        row["name"] = f"m{row['id']}" if counts[row["id"]] == 1 else f"m{row['id']}-{seen[row['id']]}"
        row["label"] = row["top"] if counts[row["id"]] == 1 else f"{row['top']} {row['parameters']}"
    failures = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, result in pool.map(lambda row: prove(row, args.timeout), rows):
            failures += result != "proved equivalent"
            print(f"{row['id']:>3} {row['label']:18} {result}", flush=True)
    print(f"{len(rows) - failures} of {len(rows)} proved equivalent")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
