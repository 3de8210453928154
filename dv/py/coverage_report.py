#!/usr/bin/env python3
import argparse
import pathlib
import re
import subprocess
import sys
from collections import defaultdict

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
RECORD = re.compile(r"^C '(.*)' (\d+)$")
RANGE = re.compile(r"^(\d+)(?:-(\d+))?$")


class ReportError(Exception):
    pass


def parse_point(text, where):
    fields = {}
    for item in text.split("\x01")[1:]:
        key, separator, value = item.partition("\x02")
        if not separator:
            raise ReportError(f"{where}: field without a value: {item!r}")
        fields[key] = value
    for key in ("f", "l", "t", "page"):
        if key not in fields:
            raise ReportError(f"{where}: point without {key}")
    return fields


def span_lines(fields, where):
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        match = RANGE.match(part)
        if not match:
            raise ReportError(f"{where}: unreadable line span {part!r}")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines.update(range(first, last + 1))
    return lines


def read_points(path):
    """Counts of one merged file, summed over instances and keyed by source position."""
    points = defaultdict(int)
    spans = {}
    lines = path.read_text(errors="strict").splitlines()
    if not lines or lines[0] != "# SystemC::Coverage-3":
        raise ReportError(f"{path}: not a Verilator coverage file")
    for number, line in enumerate(lines[1:], 2):
        where = f"{path}:{number}"
        match = RECORD.match(line)
        if not match:
            raise ReportError(f"{where}: unparsed line: {line[:120]!r}")
        fields = parse_point(match.group(1), where)
        kind = fields["t"]
        if kind in ("line", "branch"):
            name = fields.get("o", "")
        elif kind == "user":
            name = fields.get("o", "")
        elif kind == "covergroup":
            name = fields.get("h", "")
        else:
            raise ReportError(f"{where}: point of type {kind}, which the build does not enable")
        key = (kind, fields["f"], int(fields["l"]), int(fields.get("n", 0)), name)
        points[key] += int(match.group(2))
        spans[key] = span_lines(fields, where)
    return points, spans


def read_exclusions(path, root):
    """Lines of the form 'file:line[-last] | source text | reason' and 'cover name | reason'."""
    lines = {}
    covers = {}
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        where = f"{path}:{number}"
        parts = [part.strip() for part in text.split(" | ")]
        if parts[0].startswith("cover "):
            if len(parts) != 2 or not parts[1]:
                raise ReportError(f"{where}: a cover waiver needs a name and a reason")
            covers[parts[0][6:].strip()] = parts[1]
            continue
        if len(parts) != 3 or not parts[2]:
            raise ReportError(f"{where}: an exclusion needs a position, the source text and a reason")
        file_name, _, span = parts[0].rpartition(":")
        match = RANGE.match(span)
        if not file_name or not match:
            raise ReportError(f"{where}: unreadable position {parts[0]!r}")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        source = root / file_name
        if not source.is_file():
            raise ReportError(f"{where}: no file {file_name}")
        source_lines = source.read_text().splitlines()
        if first > len(source_lines) or source_lines[first - 1].strip() != parts[1]:
            raise ReportError(f"{where}: line {first} of {file_name} is no longer {parts[1]!r}")
        for line in range(first, last + 1):
            lines[(file_name, line)] = parts[2]
    return lines, covers


def unit_of(file_name):
    parts = file_name.split("/")
    return parts[1] if len(parts) > 2 else pathlib.Path(file_name).stem.removeprefix("jm_")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", required=True, type=pathlib.Path)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--name", default="coverage")
    parser.add_argument("--merge-tool", default="verilator_coverage")
    parser.add_argument("--list", required=True, type=pathlib.Path, help="coverage files, one a line")
    args = parser.parse_args()
    root = pathlib.Path.cwd()

    try:
        files = [pathlib.Path(line) for line in args.list.read_text().split() if line]
        if not files:
            raise ReportError("no coverage files listed")
        missing = [str(path) for path in files if not path.is_file() or path.stat().st_size == 0]
        if missing:
            raise ReportError(f"{len(missing)} coverage files missing or empty: " + ", ".join(missing[:20]))

        args.out.mkdir(parents=True, exist_ok=True)
        merged = args.out / "merged.dat"
        merged.unlink(missing_ok=True)
        result = subprocess.run([args.merge_tool, "--write", str(merged)] + [str(path) for path in files],
                                capture_output=True, text=True)
        if result.returncode != 0 or not merged.is_file():
            raise ReportError("verilator_coverage could not merge the files: " + result.stderr.strip()[-2000:])
        points, spans = read_points(merged)
        excluded_lines, waived_covers = read_exclusions(args.exclusions, root)
    except (ReportError, OSError, UnicodeDecodeError, ValueError) as error:
        print(f"{args.name}: FAIL {error}")
        return 1

    # Lines come from the line points and a line is hit when every point on it was hit. Branches
    # are the branch points (if, else and both results of ?:) and the case items.
    line_hits = {}
    arms = defaultdict(lambda: [0, 0])
    unhit_arms = []
    used_exclusions = set()
    for key, count in points.items():
        kind, file_name, line, column, name = key
        if kind not in ("line", "branch") or not file_name.startswith("rtl/"):
            continue
        own = {position for position in ((file_name, number) for number in spans[key])
               if position not in excluded_lines}
        used_exclusions.update({(file_name, number) for number in spans[key]} - own)
        if not own:
            continue
        if kind == "line":
            for position in own:
                line_hits[position] = line_hits.get(position, True) and count > 0
        if kind == "branch" or name == "case":
            unit = unit_of(file_name)
            arms[unit][1] += 1
            arms[unit][0] += count > 0
            if count == 0:
                unhit_arms.append(f"{file_name}:{line}:{column} {name}")

    lines = defaultdict(lambda: [0, 0])
    for (file_name, _), hit in line_hits.items():
        lines[unit_of(file_name)][1] += 1
        lines[unit_of(file_name)][0] += hit

    stale = sorted(set(excluded_lines) - used_exclusions)
    failed = False
    print(f"{args.name}: {len(files)} files merged into {merged}")
    print(f"{args.name}: {'unit':8} {'lines':>21} {'branches':>21}")
    total_lines = [0, 0]
    total_arms = [0, 0]
    for unit in sorted(set(lines) | set(arms)):
        line_hit, line_total = lines[unit]
        arm_hit, arm_total = arms[unit]
        total_lines = [total_lines[0] + line_hit, total_lines[1] + line_total]
        total_arms = [total_arms[0] + arm_hit, total_arms[1] + arm_total]
        print(f"{args.name}: {unit:8} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):6.1f}% "
              f"{arm_hit:6}/{arm_total:<6} {percent(arm_hit, arm_total):6.1f}%")
    line_figure = percent(*total_lines)
    arm_figure = percent(*total_arms)
    print(f"{args.name}: {'all':8} {total_lines[0]:6}/{total_lines[1]:<6} {line_figure:6.1f}% "
          f"{total_arms[0]:6}/{total_arms[1]:<6} {arm_figure:6.1f}%")
    print(f"{args.name}: {len(excluded_lines)} lines excluded in {args.exclusions}")
    if not total_lines[1]:
        print(f"{args.name}: FAIL no rtl/ lines in the coverage data")
        failed = True
    if line_figure < LINE_TARGET or arm_figure < BRANCH_TARGET:
        print(f"{args.name}: FAIL lines {line_figure:.1f}% and branches {arm_figure:.1f}% against "
              f"{LINE_TARGET:.0f}% each")
        failed = True
    for file_name, line in stale:
        print(f"{args.name}: FAIL exclusion {file_name}:{line} has no coverage point")
        failed = True

    # cover properties and covergroup bins of dv/sva
    covers = defaultdict(int)
    for key, count in points.items():
        kind, file_name, line, _, name = key
        if kind in ("user", "covergroup") and file_name.startswith("dv/sva/"):
            covers[f"{pathlib.Path(file_name).stem}.{name}"] += count
    if not covers:
        print(f"{args.name}: FAIL no cover points of dv/sva in the coverage data")
        failed = True
    unhit = sorted(name for name, count in covers.items() if count == 0)
    print(f"{args.name}: cover points {len(covers) - len(unhit)} of {len(covers)} hit")
    for name in unhit:
        if name in waived_covers:
            print(f"{args.name}: cover {name} not hit, waived: {waived_covers[name]}")
        else:
            print(f"{args.name}: FAIL cover {name} never hit")
            failed = True
    for name in sorted(set(waived_covers) - set(covers)):
        print(f"{args.name}: FAIL waiver for cover {name}, which does not exist")
        failed = True
    for name in sorted(set(waived_covers) & set(covers)):
        if covers[name]:
            print(f"{args.name}: waiver for cover {name} no longer needed, hit {covers[name]} times")

    # unhit lines and arms for the engineer
    with (args.out / "unhit.txt").open("w") as handle:
        for file_name, line in sorted(position for position, hit in line_hits.items() if not hit):
            handle.write(f"line {file_name}:{line}\n")
        for arm in sorted(unhit_arms):
            handle.write(f"arm {arm}\n")
        for name, count in sorted(covers.items()):
            handle.write(f"cover {name} {count}\n")
    print(f"{args.name}: unhit lines and arms in {args.out / 'unhit.txt'}")
    print(f"{args.name}: {'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
