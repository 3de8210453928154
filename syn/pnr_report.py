#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
VIOLATIONS = re.compile(r"Number of violations = (\d+)")
SYNTH_CELLS = re.compile(r"^\s+(\d+)\s+\S+\s+cells$", re.MULTILINE)
HOLD_BUFFERS = re.compile(r"Inserted (\d+) hold buffers")
NO_HOLD = "No hold violations found"
PEAK = re.compile(r"^Elapsed time: .* Peak memory: (\d+)KB\.$", re.MULTILINE)
SYNTH_CELL_TYPE = re.compile(r"^\s+(\d+)\s+\S+\s+(\w+_ASAP7_\w+)$", re.MULTILINE)


class ReportError(Exception):
    pass


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"missing corner report {path}")
    paths = {}
    fields = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] in CHECKS:
            if len(words) == 3 and words[2] == "none":
                paths[(words[0], words[1])] = None
            elif len(words) == 5:
                try:
                    slack = float(words[2]) / 1000.0
                except ValueError:
                    raise ReportError(f"{path}: unparsed line {line}")
                paths[(words[0], words[1])] = (slack, words[3], words[4])
            else:
                raise ReportError(f"{path}: unparsed line {line}")
        elif words[0] in ("nets", "unrouted", "cells", "macros") and len(words) == 2:
            fields[words[0]] = int(words[1])
        elif words[0] == "cell_area_um2" and len(words) == 2:
            fields[words[0]] = float(words[1])
        elif words[0] == "die_um" and len(words) == 3:
            fields[words[0]] = (float(words[1]), float(words[2]))
        else:
            raise ReportError(f"{path}: unparsed line {line}")
    for check in CHECKS:
        for corner in CORNERS:
            if (check, corner) not in paths:
                raise ReportError(f"{path}: no {check} figure at corner {corner}")
    for key in ("nets", "unrouted", "cells", "macros", "cell_area_um2", "die_um"):
        if key not in fields:
            raise ReportError(f"{path}: no {key} line")
    if fields["nets"] == 0:
        raise ReportError(f"{path}: no signal nets")
    return paths, fields


def read_route_log(path):
    if not path.is_file():
        raise ReportError(f"missing detailed route log {path}")
    counts = VIOLATIONS.findall(path.read_text())
    if not counts:
        raise ReportError(f"{path}: no violation count")
    return int(counts[-1])


def read_time(path):
    if not path.is_file():
        raise ReportError(f"missing run time {path}")
    fields = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) != 2 or words[0] not in ("wall_s", "threads") or not words[1].isdigit():
            raise ReportError(f"{path}: unparsed line {line}")
        fields[words[0]] = int(words[1])
    for key in ("wall_s", "threads"):
        if key not in fields:
            raise ReportError(f"{path}: no {key} line")
    return fields


# largest process of every flow step, each step's log ends with its own figure. A step
# still running or stopped writes a .tmp.log, which has none
def read_peak(logs, finished=True):
    peaks = []
    for log in sorted(logs.glob("*.log")):
        found = [int(kb) for kb in PEAK.findall(log.read_text(errors="replace"))]
        if finished and not found:
            raise ReportError(f"{log}: no peak memory")
        peaks += found
    if not peaks:
        raise ReportError(f"no peak memory in {logs}")
    return max(peaks) / 1024 / 1024


def read_synth_cells(path):
    if not path.is_file():
        raise ReportError(f"missing synthesis report {path}")
    counts = SYNTH_CELLS.findall(path.read_text())
    if not counts:
        raise ReportError(f"{path}: no cell count")
    return int(counts[0])


# hold repair runs after clock tree synthesis and again after global routing
def read_hold_buffers(logs):
    total = 0
    for step in ("4_1_cts.log", "5_1_grt.log"):
        log = logs / step
        if not log.is_file():
            raise ReportError(f"missing log {log}")
        text = log.read_text()
        counts = HOLD_BUFFERS.findall(text)
        if not counts and NO_HOLD not in text:
            raise ReportError(f"{log}: no hold repair result")
        total += sum(int(count) for count in counts)
    return total


def run_text(root, unit, routed=True):
    logs = root / "flow/logs/asap7/jm_mxu" / unit
    time = read_time(root / f"{unit}.time")
    peak = read_peak(logs, finished=routed)
    text = f"{time['wall_s'] / 60:.0f} min, {time['threads']} threads, {peak:.1f} GB"
    if routed:
        synth = read_synth_cells(root / "flow/reports/asap7/jm_mxu" / unit / "synth_stat.txt")
        text += f", {synth} cells synthesized, {read_hold_buffers(logs)} hold buffers"
    return text


def read_unit(root, unit):
    done = root / f"{unit}.done"
    if not done.is_file():
        if (root / f"{unit}.flow.log").is_file():
            try:
                run = f"flow failed ({run_text(root, unit, routed=False)})"
            except ReportError:
                run = "flow unfinished or stopped"
            raise ReportError(f"{run}, see {root / unit}.flow.log")
        raise ReportError("not run")
    commit = done.read_text().strip()
    flow = root / "flow"
    paths, fields = read_corners(flow / "reports/asap7/jm_mxu" / unit / "6_corners.rpt")
    drc = read_route_log(flow / "logs/asap7/jm_mxu" / unit / "5_2_route.log")
    return commit, paths, fields, drc, run_text(root, unit)


def slack_text(path):
    return "none" if path is None else f"{path[0]:.3f}"


# the ASAP7 flops, with any latch counted among them
def read_synth_flops(path):
    types = SYNTH_CELL_TYPE.findall(path.read_text())
    if not types:
        raise ReportError(f"{path}: no cell types")
    return sum(int(count) for count, name in types
               if name.startswith(("DFF", "ASYNC_DFF", "DHL", "DLL")))


# the report of cut_units.tcl, which must name exactly the modules asked for
def read_cut(path, modules):
    if not path.is_file():
        raise ReportError(f"missing cut report {path}")
    removed = []
    added = []
    counts = None
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 3 and words[0] == "removed":
            removed.append((words[1], words[2]))
        elif len(words) == 2 and words[0] == "port":
            added.append(words[1])
        elif len(words) == 2 and words[0] == "clock":
            continue
        elif len(words) == 3 and words[0] == "ports" and words[1].isdigit() and words[2].isdigit():
            counts = (int(words[1]), int(words[2]))
        else:
            raise ReportError(f"{path}: unparsed line {line}")
    if counts is None:
        raise ReportError(f"{path}: no ports line")
    if sorted({module for _, module in removed}) != sorted(set(modules)):
        raise ReportError(f"{path}: removed {sorted({module for _, module in removed})}, "
                          f"asked for {sorted(set(modules))}")
    if counts[1] - counts[0] != len(added):
        raise ReportError(f"{path}: {len(added)} new ports listed, {counts[1] - counts[0]} counted")
    return removed, added


def synth_only(root, unit, modules):
    cells_file = root / f"{unit}.cells"
    if not cells_file.is_file():
        raise ReportError(f"pnr-synth {unit}: not run")
    commit = cells_file.read_text().strip()
    reports = root / "flow/reports/asap7/jm_mxu" / unit
    cells = read_synth_cells(reports / "synth_stat.txt")
    flops = read_synth_flops(reports / "synth_stat.txt")
    print(f"pnr-synth {unit}: {cells} cells, {flops} flops, commit {commit}")
    cut = reports / "synth_cut.txt"
    if modules:
        removed, added = read_cut(cut, modules)
        print(f"pnr-synth {unit}: {len(removed)} instances removed, {len(added)} ports added")
        for instance, module in removed:
            print(f"  {instance} ({module})")
    elif cut.is_file():
        raise ReportError(f"{cut}: a cut in a row without one")
    if cells > 40000:
        print(f"pnr-synth {unit}: past 40,000 cells")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--units", nargs="+")
    parser.add_argument("--synth", help="cell count of a row from the flow's synthesis alone")
    parser.add_argument("--cut", default="", help="modules cut from the row, for --synth")
    args = parser.parse_args()

    if args.synth:
        try:
            synth_only(args.dir, args.synth, args.cut.split())
        except ReportError as error:
            print(error)
            sys.exit(1)
        return
    if not args.units:
        parser.error("--units or --synth is required")

    columns = [f"{check} {corner}" for corner in CORNERS for check in CHECKS]
    print("pnr: ASAP7, clock 2.08 ns, worst slack in ns per corner")
    print(f"{'unit':<18} {'commit':<14} {'cells':>7} {'macros':>6} {'area um2':>9} "
          + " ".join(f"{name:>9}" for name in columns)
          + f" {'unrouted':>8} {'drc':>5}  result  run")

    failing = []
    details = []
    for unit in args.units:
        try:
            commit, paths, fields, drc, run = read_unit(args.dir, unit)
        except ReportError as error:
            print(f"{unit:<18} {str(error)}")
            failing.append(unit)
            continue
        slacks = [paths[(check, corner)] for corner in CORNERS for check in CHECKS]
        negative = [path for path in slacks if path is not None and path[0] < 0]
        passed = not negative and fields["unrouted"] == 0 and drc == 0
        print(f"{unit:<18} {commit:<14} {fields['cells']:>7} {fields['macros']:>6} "
              f"{fields['cell_area_um2']:>9.0f} "
              + " ".join(f"{slack_text(path):>9}" for path in slacks)
              + f" {fields['unrouted']:>8} {drc:>5}  {'pass' if passed else 'fail':<6}  {run}")
        if not passed:
            failing.append(unit)
        for name, path in zip(columns, slacks):
            if path is not None and path[0] < 0:
                details.append(f"  {unit} {name}: {path[1]} -> {path[2]}")

    if details:
        print("pnr: failing paths")
        print("\n".join(details))
    if failing:
        print(f"pnr: no pass for {' '.join(failing)}")
        sys.exit(1)
    print("pnr: every unit routed and timed at both corners")


if __name__ == "__main__":
    main()
