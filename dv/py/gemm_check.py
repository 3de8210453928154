#!/usr/bin/env python3
import argparse
import math
import pathlib
import sys

import ml_dtypes
import numpy as np

FP_TYPES = {2: ml_dtypes.float8_e4m3fn, 3: ml_dtypes.float8_e5m2, 4: ml_dtypes.float4_e2m1fn}
BLOCK = 32
FLT_MAX = float(np.finfo(np.float32).max)
# FLT_MAX plus half an ULP, the smallest magnitude that rounds to infinity
OVERFLOW = 2.0**128 - 2.0**103


def check_int(stem, m, n, k, a_fmt, b_fmt):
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


def decode(path, fmt, rows, count):
    raw = np.fromfile(path, dtype=np.uint8)
    if fmt == 4:
        raw = raw.reshape(rows, (count + 1) // 2)
        codes = np.empty((rows, raw.shape[1] * 2), dtype=np.uint8)
        codes[:, 0::2] = raw & 0xF
        codes[:, 1::2] = raw >> 4
        codes = codes[:, :count]
    else:
        codes = raw.reshape(rows, count)
    return np.ascontiguousarray(codes).view(FP_TYPES[fmt]).astype(np.float64)


def scales(stem, suffix, scaled, rows, blocks):
    if not scaled:
        return np.ones((rows, blocks))
    raw = np.fromfile(f"{stem}.{suffix}", dtype=np.uint8).reshape(rows, blocks)
    return raw.view(ml_dtypes.float8_e8m0fnu).astype(np.float64)


def check_fp(stem, m, n, k, a_fmt, b_fmt, a_scaled, b_scaled, ovf_nan):
    blocks = math.ceil(k / BLOCK)
    a = decode(f"{stem}.a", a_fmt, m, k)
    b = decode(f"{stem}.b", b_fmt, k, n)
    a_scale = scales(stem, "as", a_scaled, m, blocks)
    b_scale = scales(stem, "bs", b_scaled, n, blocks)
    bits = np.fromfile(f"{stem}.c", dtype="<u4").reshape(m, n)
    c = bits.view(np.float32).astype(np.float64)

    # scaled block sums and their magnitudes in float64, NaN and infinities by IEEE rules
    values = np.zeros((blocks, m, n))
    magnitudes = np.zeros((blocks, m, n))
    with np.errstate(invalid="ignore", over="ignore"):
        for j in range(blocks):
            low, high = j * BLOCK, min(k, (j + 1) * BLOCK)
            products = a[:, low:high, None] * b[None, low:high, :]
            scale = a_scale[:, j, None] * b_scale[None, :, j]
            values[j] = products.sum(axis=1) * scale
            magnitudes[j] = np.abs(products).sum(axis=1) * scale
        total = values.sum(axis=0)
        finite = np.where(np.isfinite(values), values, 0.0)
        prefixes = np.cumsum(finite, axis=0)
        size = np.where(np.isfinite(magnitudes), magnitudes, 0.0).sum(axis=0)

    # rounding of 2 x blocks steps, float64 summation error, one subnormal spacing per step
    bound = ((blocks + 1) * 2.0**-24 + (k + blocks) * 2.0**-52) * size + 2 * blocks * 2.0**-149
    big_value = np.abs(finite) + bound >= OVERFLOW
    big_prefix = np.abs(prefixes) + bound >= OVERFLOW
    overflow_plus = ((big_value & (finite > 0)) | (big_prefix & (prefixes > 0))).any(axis=0)
    overflow_minus = ((big_value & (finite < 0)) | (big_prefix & (prefixes < 0))).any(axis=0)

    saturated = ~np.isnan(c) & (np.abs(c) == FLT_MAX) & (not ovf_nan)
    got_inf = np.isinf(c) | saturated
    got_nan = np.isnan(c)
    good_nan = got_nan & (bits == 0x7FC00000)

    want_nan = np.isnan(total)
    want_plus = np.isposinf(total)
    want_minus = np.isneginf(total)
    with np.errstate(invalid="ignore"):
        finite_ok = np.isfinite(total) & np.isfinite(c) & (np.abs(c - total) <= bound)

    plus_ok = got_inf & (c > 0) & (want_plus | overflow_plus)
    minus_ok = got_inf & (c < 0) & (want_minus | overflow_minus)
    # infinities of both signs, from the products or from overflow, give NaN
    nan_ok = good_nan & (want_nan | ((want_plus | overflow_plus) & (want_minus | overflow_minus)))
    ok = np.where(want_nan, nan_ok, finite_ok | plus_ok | minus_ok | nan_ok)
    if not ovf_nan:
        ok &= ~np.isinf(c)

    bad = np.argwhere(~ok)
    if bad.size:
        row, col = bad[0]
        print(f"{stem.name}: {len(bad)} of {m * n} elements out of bound, first C[{row}][{col}] = "
              f"0x{int(bits[row, col]):08x} ({float(c[row, col])!r}), float64 "
              f"{float(total[row, col])!r} within {float(bound[row, col])!r}")
        return False
    return True


def check(meta_path):
    fields = meta_path.read_text().split()
    stem = meta_path.with_suffix("")
    try:
        if fields[0] == "fp":
            return check_fp(stem, *(int(value) for value in fields[1:9]))
        return check_int(stem, *(int(value) for value in fields[:5]))
    except (OSError, ValueError, TypeError, IndexError) as error:
        print(f"{stem.name}: unreadable dump ({error})")
        return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=pathlib.Path)
    args = parser.parse_args()
    metas = sorted(args.folder.glob("*.meta"))
    failures = sum(not check(meta) for meta in metas)
    print(f"{'FAIL' if failures or not metas else 'PASS'} gemm_check {len(metas)} GEMMs, "
          f"{failures} failing")
    return 1 if failures or not metas else 0


if __name__ == "__main__":
    sys.exit(main())
