#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

PERIOD_NS = 2.08


def fail(message):
    print(f"synth: {message}")
    sys.exit(1)


def read_report(path):
    if not path.is_file():
        fail(f"missing timing report {path}")
    fields = {}
    blocks = {}
    regions = []
    for line in path.read_text().splitlines():
        key, _, value = line.partition(" ")
        if key == "region":
            words = value.split()
            if len(words) != 4:
                fail(f"{path}: unparsed line {line}")
            regions.append((words[0], float(words[1]) / 1000.0, words[2], words[3]))
        elif key == "block":
            name, _, count = value.partition(" ")
            blocks[name] = int(count)
        else:
            fields[key] = value.strip()
    if fields.get("paths", "0") == "0":
        fail(f"{path}: no timed path")
    try:
        return {
            "slack": float(fields["slack_ps"]) / 1000.0,
            "start": fields["startpoint"],
            "end": fields["endpoint"],
            "cells": int(fields["cells"]),
            "area": float(fields["area_um2"]),
            "blocks": blocks,
            "regions": regions,
        }
    except (KeyError, ValueError):
        fail(f"{path}: unparsed timing report")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--tops", nargs="+", required=True)
    parser.add_argument("--block", action="append", default=[])
    args = parser.parse_args()

    blocks = {}
    for item in args.block:
        top, _, block = item.partition("=")
        unit, _, design = block.partition(":")
        blocks.setdefault(top, []).append((unit, design))

    results = {}
    for name in args.units + args.tops:
        results[name] = read_report(args.dir / f"{name}.sta")

    # a block's cells and area include the blocks it reads as timing models
    totals = {}

    def total(name):
        if name not in totals:
            report = results[name]
            cells = report["cells"]
            area = report["area"]
            notes = []
            for unit, design in blocks.get(name, []):
                if unit not in results:
                    fail(f"{name}: block {unit} is not a unit of the run")
                count = report["blocks"].get(design, 0)
                if count == 0:
                    fail(f"{name}: no instance of {design}")
                unit_cells, unit_area, _ = total(unit)
                cells += count * unit_cells
                area += count * unit_area
                notes.append(f"{count} {design}")
            totals[name] = (cells, area, ", ".join(notes))
        return totals[name]

    rows = []
    for name in args.units + args.tops:
        cells, area, notes = total(name)
        rows.append((name, results[name], cells, area, notes))

    print(f"synth: ASAP7 slow corner, clock {PERIOD_NS} ns")
    print(f"{'block':<20} {'slack ns':>9} {'cells':>10} {'area um2':>12}  worst path")
    for name, report, cells, area, _ in rows:
        print(f"{name:<20} {report['slack']:>9.3f} {cells:>10} {area:>12.1f}  "
              f"{report['start']} -> {report['end']}")
    for name, _, _, _, notes in rows:
        if notes:
            print(f"{name}: slack of the logic between blocks, blocks as timing models ({notes}),"
                  " cells and area include every block instance")

    for name, report, _, _, _ in rows:
        if report["regions"]:
            print(f"{name}: worst path into each top-level instance")
            for instance, slack, start, end in report["regions"]:
                print(f"  {instance:<18} {slack:>9.3f}  {start} -> {end}")

    failing = [name for name, report, *_ in rows if report["slack"] < 0]
    if failing:
        fail(f"setup not met in {' '.join(failing)}")
    print("synth: setup met in every block and top")


if __name__ == "__main__":
    main()
