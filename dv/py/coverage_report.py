#!/usr/bin/env python3
import argparse
import hashlib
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


def unit_of_checker(stem, units, root):
    bound = list((root / "rtl").glob(f"*/{stem.removesuffix('_chk')}.sv"))
    if bound:
        return unit_of(str(bound[0].relative_to(root)))
    words = stem.removeprefix("jm_").split("_")
    for count in range(len(words), 0, -1):
        if "_".join(words[:count]) in units:
            return "_".join(words[:count])
    return stem


def source_digests(root):
    return {str(path.relative_to(root)): hashlib.sha256(path.read_bytes()).hexdigest()
            for path in sorted((root / "rtl").rglob("*")) if path.is_file()}


def read_digests(path):
    digests = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        digest, separator, file_name = line.partition("  ")
        if not separator or not file_name:
            raise ReportError(f"{path}:{number}: unparsed line: {line[:120]!r}")
        digests[file_name] = digest
    return digests


def read_reference(folder, root):
    """Line points of another report's merge, which must have read the same rtl/ sources."""
    digests = read_digests(folder / "rtl.sha256")
    current = source_digests(root)
    changed = sorted(name for name in set(digests) | set(current) if digests.get(name) != current.get(name))
    if changed:
        raise ReportError(f"reference {folder} was merged from other rtl/ sources: " + ", ".join(changed[:20]))
    points, spans = read_points(folder / "merged.dat")
    hits = {}
    for key, count in points.items():
        kind, file_name = key[0], key[1]
        if kind == "line" and file_name.startswith("rtl/"):
            for number in spans[key]:
                hits[(file_name, number)] = hits.get((file_name, number), True) and count > 0
    return hits


def read_not_included(entries, test_list):
    """Tests of the list whose coverage is left out, each as name=reason."""
    listed = set()
    if entries and test_list is None:
        raise ReportError("tests left out without --test-list")
    if entries:
        listed = {line.split()[0] for line in test_list.read_text().splitlines()
                  if line.strip() and not line.startswith("#")}
    tests = {}
    for entry in entries:
        name, _, reason = entry.partition("=")
        if not name or not reason.strip():
            raise ReportError(f"test {name or entry!r} left out without a reason")
        if name not in listed:
            raise ReportError(f"test {name} left out, but {test_list} has no such test")
        tests[name] = reason.strip()
    return tests


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cell(hit, total):
    figure = f"{percent(hit, total):6.1f}%" if total else f"{'-':>7}"
    return f"{hit:6}/{total:<6} {figure}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", required=True, type=pathlib.Path)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--name", default="coverage")
    parser.add_argument("--merge-tool", default="verilator_coverage")
    parser.add_argument("--list", required=True, type=pathlib.Path, help="coverage files, one a line")
    parser.add_argument("--reference", type=pathlib.Path,
                        help="output folder of another build's report, for the lines only this build has")
    parser.add_argument("--not-included", action="append", default=[], metavar="TEST=REASON",
                        help="a test of --test-list whose coverage file is not merged")
    parser.add_argument("--test-list", type=pathlib.Path)
    args = parser.parse_args()
    root = pathlib.Path.cwd()

    try:
        not_included = read_not_included(args.not_included, args.test_list)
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
        with (args.out / "rtl.sha256").open("w") as handle:
            for file_name, digest in source_digests(root).items():
                handle.write(f"{digest}  {file_name}\n")
        points, spans = read_points(merged)
        excluded_lines, waived_covers = read_exclusions(args.exclusions, root)
        reference = read_reference(args.reference, root) if args.reference else None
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

    # cover properties and covergroup bins of dv/sva, counted with the unit of their checker
    covers = defaultdict(int)
    for key, count in points.items():
        kind, file_name, line, _, name = key
        if kind in ("user", "covergroup") and file_name.startswith("dv/sva/"):
            covers[f"{pathlib.Path(file_name).stem}.{name}"] += count
    unit_names = {path.name for path in (root / "rtl").iterdir() if path.is_dir()}
    cover_units = defaultdict(lambda: [0, 0])
    for name, count in covers.items():
        unit = unit_of_checker(name.split(".")[0], unit_names, root)
        cover_units[unit][1] += 1
        cover_units[unit][0] += count > 0

    stale = sorted(set(excluded_lines) - used_exclusions)
    failed = False
    print(f"{args.name}: {len(files)} files merged into {merged}")
    for test, reason in sorted(not_included.items()):
        print(f"{args.name}: test {test} of {args.test_list} not included: {reason}")
    print(f"{args.name}: {'unit':8} {'lines':>21} {'branches':>21} {'cover points':>21}")
    total_lines = [0, 0]
    total_arms = [0, 0]
    total_covers = [0, 0]
    for unit in sorted(set(lines) | set(arms) | set(cover_units)):
        line_hit, line_total = lines[unit]
        arm_hit, arm_total = arms[unit]
        cover_hit, cover_total = cover_units[unit]
        total_lines = [total_lines[0] + line_hit, total_lines[1] + line_total]
        total_arms = [total_arms[0] + arm_hit, total_arms[1] + arm_total]
        total_covers = [total_covers[0] + cover_hit, total_covers[1] + cover_total]
        print(f"{args.name}: {unit:8} {cell(line_hit, line_total)} {cell(arm_hit, arm_total)} "
              f"{cell(cover_hit, cover_total)}")
    line_figure = percent(*total_lines)
    arm_figure = percent(*total_arms)
    print(f"{args.name}: {'all':8} {cell(*total_lines)} {cell(*total_arms)} {cell(*total_covers)}")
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

    # Lines that the reference build has no point for exist only in this build. Lines that the
    # reference has but never hit may still be reachable in this build alone, so both are listed.
    if reference is not None:
        own_lines = sorted(position for position in line_hits if position not in reference)
        own_unhit = [position for position in own_lines if not line_hits[position]]
        shared_unhit = sorted(position for position, hit in line_hits.items()
                              if not hit and position in reference and not reference[position])
        print(f"{args.name}: {len(own_lines)} lines have no point in {args.reference}, "
              f"{len(own_unhit)} of them not hit")
        for file_name, line in own_unhit:
            print(f"{args.name}: line {file_name}:{line} only in this build, not hit")
        print(f"{args.name}: {len(shared_unhit)} lines not hit here nor in {args.reference}")
        with (args.out / "build_only.txt").open("w") as handle:
            for file_name, line in own_lines:
                handle.write(f"{'hit' if line_hits[(file_name, line)] else 'unhit'} {file_name}:{line}\n")
            for file_name, line in shared_unhit:
                handle.write(f"unhit-both {file_name}:{line}\n")
        print(f"{args.name}: lines of this build alone in {args.out / 'build_only.txt'}")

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
