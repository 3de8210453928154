#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test."""

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

COPIED = ["Makefile", "rtl", "dv", "syn", "sw"]
CACHE = Path("build/mutants/ccache")
CACHE_SIZE = "2G"

# The control, sequencer and post-process testbenches are built at -O0 for make test. Most of
# a copy's build comes from the cache, and a mutant that hangs runs to the watchdog, which is
# several times faster at -O1.
TARGET_VARIABLES = {"test-ctrl": ["CTRL_OPT_FLAGS="], "test-seq": ["SEQ_OPT_FLAGS="],
                    "test-vpu": ["VPU_PP_OPT_FLAGS="]}


def matching(lines, row):
    return [number for number, line in enumerate(lines) if line.strip() == row["old"]]


def apply(tree, row):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the line may have moved since the draw, so take the nearest line with the same text
        matches = matching(lines, row)
        if not matches:
            return False
        index = min(matches, key=lambda number: abs(number - index))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


BUILD_ERROR = re.compile(r"^%Error(-[A-Z0-9]+)?: \S+:\d+:\d+:|: error: |Error \d+ \(ignored\)$|^make.*No rule to make target", re.M)


def stop(group):
    try:
        os.killpg(group, signal.SIGKILL)
    except ProcessLookupError:
        pass


def run(tree, target, timeout, log, goal=None):
    """Make the goal (the target by default) in the copy with the target's variables, and return
    passed, failed or time-out with the wall and CPU seconds it took."""
    # One failing seed kills the mutant, so the target stops there. The copies share a compiler
    # cache of their own, bounded in size, because the objects of the mutated files are never
    # used again. Paths below the copy are hashed as relative paths, so every file that the
    # mutant leaves unchanged is compiled once for all copies of the target.
    environment = dict(os.environ, CCACHE_DIR=str(CACHE.resolve()), CCACHE_MAXSIZE=CACHE_SIZE,
                       CCACHE_BASEDIR=str(tree.resolve()))
    start = time.monotonic()
    with log.open("w") as handle:
        process = subprocess.Popen(["make", "-C", str(tree), "BUILDS=small", "COVERAGE=off", "FAIL_FAST=1",
                                    *TARGET_VARIABLES.get(target, []), goal or target],
                                   stdout=handle, stderr=subprocess.STDOUT, start_new_session=True,
                                   env=environment)
        # the whole group is stopped, so no compile or simulation of the copy runs on
        timer = threading.Timer(timeout, stop, (process.pid,))
        timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        timed_out = not timer.is_alive()
        timer.cancel()
    seconds = time.monotonic() - start, usage.ru_utime + usage.ru_stime
    if timed_out:
        return "time-out", seconds
    return "passed" if os.waitstatus_to_exitcode(status) == 0 else "failed", seconds


class JobSlots:
    """Job slots shared with the calling make through its job server, when there is one."""

    def __init__(self):
        self.fifo = None
        self.lock = threading.Lock()
        self.own_slot_free = True
        for flag in os.environ.get("MAKEFLAGS", "").split():
            if flag.startswith("--jobserver-auth=fifo:"):
                self.fifo = os.open(flag.split(":", 1)[1], os.O_RDWR)

    # the slot of this process runs one mutant, every other mutant takes a token first
    def take(self):
        with self.lock:
            if self.own_slot_free or self.fifo is None:
                self.own_slot_free = False
                return None
        return os.read(self.fifo, 1)

    def give(self, token):
        if token is None:
            with self.lock:
                self.own_slot_free = True
        else:
            os.write(self.fifo, token)


def copy(tree):
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for name in COPIED:
        source = Path(name)
        if source.is_dir():
            shutil.copytree(source, tree / name, ignore=shutil.ignore_patterns("build"))
        elif source.exists():
            shutil.copy2(source, tree / name)


def mutant(row, timeout):
    tree = Path("build/mutants") / f"m{row['id']}"
    copy(tree)
    if not apply(tree, row):
        return row, "line gone", (0.0, 0.0)
    try:
        result, seconds = run(tree, row["test"], timeout, tree / "mutant.log")
    finally:
        clean(tree / "build")
    if result == "time-out":
        return row, "time-out (not a kill)", seconds
    if result == "passed":
        return row, "survived", seconds
    if BUILD_ERROR.search((tree / "mutant.log").read_text(errors="replace")):
        return row, "no build", seconds
    return row, "killed", seconds


def prebuild(target, timeout):
    """Build the testbenches of the target from an unmutated copy, without running them."""
    tree = Path("build/mutants") / f"clean-{target}"
    copy(tree)
    try:
        result, seconds = run(tree, target, timeout, tree / "build.log",
                              goal="build-" + target.removeprefix("test-"))
    finally:
        clean(tree / "build")
    return target, "built" if result == "passed" else f"build {result}", seconds


def clean(build):
    """Delete the build output of a copy and keep its logs."""
    for path in sorted(build.rglob("*"), reverse=True):
        if path.is_symlink() or path.is_file():
            if path.suffix != ".log":
                path.unlink()
        elif path.is_dir() and not any(path.iterdir()):
            path.rmdir()


def reasons(name):
    listed = {}
    if Path(name).exists():
        for line in Path(name).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                number, reason = line.split(maxsplit=1)
                listed[number] = reason
    return listed


def check(rows):
    missing = 0
    for row in rows:
        path = Path(row["file"])
        if not path.exists() or not matching(path.read_text().splitlines(), row):
            missing += 1
            print(f"{row['id']:>3} {row['unit']:8} {row['file']}: line gone", flush=True)
    print(f"{len(rows) - missing} of {len(rows)} rows find their line")
    return 1 if missing else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/table.csv")
    parser.add_argument("--known", default="dv/mutants/known_survivors.txt",
                        help="survivors listed with a reason in the known issues")
    parser.add_argument("--units", default="", help="comma-separated units to run, empty for all")
    parser.add_argument("--ids", default="", help="comma-separated rows to run, empty for all")
    parser.add_argument("--jobs", type=int, default=2, help="mutants run at once")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per mutant")
    parser.add_argument("--pending", default="dv/mutants/pending.txt",
                        help="rows not yet run to a result, listed with a reason in the known issues")
    parser.add_argument("--check", action="store_true",
                        help="only check that every selected row still finds its line")
    args = parser.parse_args()

    rows = list(csv.DictReader(open(args.table)))
    units = set(filter(None, args.units.split(",")))
    ids = set(filter(None, args.ids.split(",")))
    rows = [row for row in rows if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    if not rows:
        print("no mutants selected")
        return 1

    if args.check:
        return check(rows)

    known = reasons(args.known)
    pending = reasons(args.pending)
    print(f"{'id':>3} {'unit':8} {'test':18} {'wall':>6} {'cpu':>6} result", flush=True)
    skipped = 0
    for row in rows:
        if row["id"] in pending:
            print(f"{row['id']:>3} {row['unit']:8} {row['test']:18} not run "
                  f"(pending: {pending[row['id']]})", flush=True)
            skipped += 1
    rows = [row for row in rows if row["id"] not in pending]

    failures = 0
    killed = 0
    total_cpu = 0.0
    slots = JobSlots()

    # Each target's testbenches are first built from an unmutated copy, and its rows start only
    # after that build has ended. Every row then finds in the cache the object of each C++ file
    # that its mutant leaves unchanged, also when rows of one target run side by side. With the
    # first mutated row as the only warm-up, the rows beside each other each compiled the clean
    # version of the files that the first row had mutated.
    targets = list(dict.fromkeys(row["test"] for row in rows))
    built = {target: threading.Event() for target in targets}

    def build(target):
        token = slots.take()
        try:
            return prebuild(target, args.timeout)
        finally:
            slots.give(token)
            built[target].set()

    def one(row):
        built[row["test"]].wait()
        token = slots.take()
        try:
            return mutant(row, args.timeout)
        finally:
            slots.give(token)

    broken = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        builds = [pool.submit(build, target) for target in targets]
        futures = {row["id"]: pool.submit(one, row) for row in rows}
        for target, result, (wall, cpu) in (future.result() for future in builds):
            total_cpu += cpu
            if result != "built":
                broken += 1
            print(f"{'-':>3} {'clean':8} {target:18} {wall:6.0f} {cpu:6.0f} {result}", flush=True)
        for row, result, (wall, cpu) in (futures[row["id"]].result() for row in rows):
            total_cpu += cpu
            if result == "killed":
                killed += 1
            if row["id"] in known:
                result = f"{result} (known survivor: {known[row['id']]})"
            elif result != "killed":
                failures += 1
            print(f"{row['id']:>3} {row['unit']:8} {row['test']:18} {wall:6.0f} {cpu:6.0f} {result}", flush=True)

    print(f"{killed} of {len(rows)} killed, {len(rows) - killed - failures} known survivors, "
          f"{failures} failing, {skipped} pending and not run, {broken} clean builds failed, "
          f"{total_cpu / 60:.1f} CPU minutes with the clean builds")
    return 1 if failures or broken else 0


if __name__ == "__main__":
    sys.exit(main())
