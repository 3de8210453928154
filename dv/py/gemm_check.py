#!/usr/bin/env python3
import argparse
import pathlib
import sys

import numpy as np


def check(meta_path):
    m, n, k, a_fmt, b_fmt = (int(value) for value in meta_path.read_text().split())
    stem = meta_path.with_suffix("")
    a_type = np.int8 if a_fmt == 0 else np.uint8
    b_type = np.int8 if b_fmt == 0 else np.uint8
    a = np.fromfile(f"{stem}.a", dtype=a_type).reshape(m, k).astype(np.int64)
    b = np.fromfile(f"{stem}.b", dtype=b_type).reshape(k, n).astype(np.int64)
    c = np.fromfile(f"{stem}.c", dtype="<u4").reshape(m, n)

    exact = a @ b
    want = (exact % (1 << 32)).astype(np.uint32)

    # the float64 sum is exact while it stays below 2^53
    approx = a.astype(np.float64) @ b.astype(np.float64)
    if np.abs(approx).max(initial=0) < 2**53 and not np.array_equal(approx.astype(np.int64), exact):
        print(f"{stem.name}: integer and float64 sums disagree")
        return False

    bad = np.argwhere(c != want)
    if bad.size:
        row, col = bad[0]
        print(f"{stem.name}: {len(bad)} of {m * n} elements differ, first C[{row}][{col}] = "
              f"0x{int(c[row, col]):08x}, expected 0x{int(want[row, col]):08x}")
        return False
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=pathlib.Path)
    args = parser.parse_args()
    metas = sorted(args.folder.glob("*.meta"))
    failures = sum(not check(meta) for meta in metas)
    print(f"{'FAIL' if failures else 'PASS'} gemm_check {len(metas)} GEMMs, {failures} failing")
    return 1 if failures or not metas else 0


if __name__ == "__main__":
    sys.exit(main())
