#!/usr/bin/env python3
import argparse
import math
import pathlib
import sys

import ml_dtypes
import numpy as np
import softfloatpy as sf

FP32, BF16, E4M3, E5M2, INT8 = 1, 2, 3, 4, 5
LARGEST = {FP32: 0x7F7FFFFF, BF16: 0x7F7F, E4M3: 0x7E, E5M2: 0x7B}
NAN = {FP32: 0x7FC00000, BF16: 0x7FC0, E4M3: 0x7F, E5M2: 0x7E}
SIGN = {FP32: 0x80000000, BF16: 0x8000, E4M3: 0x80, E5M2: 0x80}
INF = {FP32: 0x7F800000, BF16: 0x7F80, E5M2: 0x7C}
NUMPY_TYPE = {BF16: ml_dtypes.bfloat16, E4M3: ml_dtypes.float8_e4m3fn, E5M2: ml_dtypes.float8_e5m2}
UNSIGNED = {BF16: np.uint16, E4M3: np.uint8, E5M2: np.uint8}


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def as_float(bits):
    return float(np.array([bits], dtype=np.uint32).view(np.float32)[0])


def to_fp32(kind, raw):
    if kind == 0:
        return bits_of(sf.i32_to_f32(sf.Int32.from_bytes(raw.to_bytes(4, "big"))))
    if kind == 1:
        return bits_of(sf.ui32_to_f32(sf.UInt32.from_bytes(raw.to_bytes(4, "big"))))
    if kind == 3:
        return (raw & 0xFFFF) << 16
    return raw


def overflow(out_fmt, negative, ovf_nan):
    if out_fmt == INT8:
        return 0x80 if ovf_nan or negative else 0x7F
    sign = SIGN[out_fmt] if negative else 0
    if not ovf_nan:
        return sign | LARGEST[out_fmt]
    if out_fmt == E4M3:
        return NAN[E4M3]
    return sign | INF[out_fmt]


def convert(value_bits, out_fmt, ovf_nan):
    value = as_float(value_bits)
    negative = bool(value_bits >> 31)
    if math.isnan(value):
        if out_fmt == INT8:
            return 0x80 if ovf_nan else 0x00
        return NAN[out_fmt]
    if math.isinf(value):
        return overflow(out_fmt, negative, ovf_nan)
    if out_fmt == FP32:
        return value_bits
    if out_fmt == INT8:
        rounded = int(np.rint(np.float64(value)))
        if rounded < -128 or rounded > 127:
            return overflow(INT8, negative, ovf_nan)
        return rounded & 0xFF
    narrow = np.array([value], dtype=np.float32).astype(NUMPY_TYPE[out_fmt])
    result = int(narrow.view(UNSIGNED[out_fmt])[0])
    if math.isnan(float(narrow[0])) or math.isinf(float(narrow[0])):
        return overflow(out_fmt, negative, ovf_nan)
    return result


def expected(kind, raw, scale, bias, flags, out_fmt):
    value = to_fp32(kind, raw)
    if flags & 1:
        value = bits_of(sf.f32_mul(f32(value), f32(scale)))
    if flags & 2:
        value = bits_of(sf.f32_add(f32(value), f32(bias)))
    return convert(value, out_fmt, bool(flags & 4))


def check_cvt(path):
    lines = path.read_text().split("\n")
    rows = [line.split() for line in lines if line.strip()]
    if not rows:
        print(f"{path.name}: no values")
        return False
    bad = 0
    for row in rows:
        if len(row) != 7:
            print(f"{path.name}: unparsed line {' '.join(row)}")
            return False
        kind, flags, out_fmt = int(row[0]), int(row[4]), int(row[5])
        raw, scale, bias, got = (int(row[i], 16) for i in (1, 2, 3, 6))
        want = expected(kind, raw, scale, bias, flags, out_fmt)
        if want != got:
            bad += 1
            if bad <= 8:
                print(f"{path.name}: kind {kind} raw {raw:08x} scale {scale:08x} bias {bias:08x} "
                      f"flags {flags} out_fmt {out_fmt}: model {got:x}, expected {want:x}")
    if bad:
        print(f"{path.name}: {bad} of {len(rows)} conversions differ")
    return bad == 0


def is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x7FFFFF) != 0


def add32(a, b):
    if is_nan32(a) or is_nan32(b):
        return NAN[FP32]
    result = bits_of(sf.f32_add(f32(a), f32(b)))
    return NAN[FP32] if is_nan32(result) else result


def max32(a, b):
    if is_nan32(a) or is_nan32(b):
        return NAN[FP32]

    def key(v):
        return (~v & 0xFFFFFFFF) if v >> 31 else (v | 0x80000000)

    return a if key(a) >= key(b) else b


# order of doc/interface.rst "Row reductions"
def reduce_row(values, op):
    combine, fill = (max32, 0xFF800000) if op == "max" else (add32, 0x80000000)
    chunks = []
    for first in range(0, len(values), 16):
        level = values[first:first + 16]
        level = level + [fill] * (16 - len(level))
        while len(level) > 1:
            level = [combine(level[2 * i], level[2 * i + 1]) for i in range(len(level) // 2)]
        chunks.append(level[0])
    partial = [fill] * 4
    for j, chunk in enumerate(chunks):
        partial[j % 4] = chunk if j < 4 else combine(partial[j % 4], chunk)
    return combine(combine(partial[0], partial[1]), combine(partial[2], partial[3]))


def check_reductions(path):
    rows = [line.split() for line in path.read_text().split("\n") if line.strip()]
    if not rows:
        print(f"{path.name}: no values")
        return False
    bad = 0
    for row in rows:
        op, cols = row[0], int(row[1])
        if op not in ("max", "sum") or len(row) != cols + 3:
            print(f"{path.name}: unparsed line {' '.join(row[:4])}")
            return False
        values = [int(v, 16) for v in row[2:2 + cols]]
        got = int(row[-1], 16)
        want = reduce_row(values, op)
        if want != got:
            bad += 1
            if bad <= 8:
                print(f"{path.name}: {op} of {cols} columns is {got:08x} in the model, expected {want:08x}")
    if bad:
        print(f"{path.name}: {bad} of {len(rows)} reductions differ")
    return bad == 0


def reduction_depth(cols):
    chunks = (cols + 15) // 16
    return 4 + max(0, (chunks + 3) // 4 - 1) + 2


# bound of doc/interface.rst "Softmax accuracy"
def check_softmax(path):
    lines = [line.split() for line in path.read_text().split("\n") if line.strip()]
    if not lines:
        print(f"{path.name}: no values")
        return False
    rows, cols = int(lines[0][0]), int(lines[0][1])
    if len(lines) != 1 + 2 * rows or any(len(line) != cols for line in lines[1:]):
        print(f"{path.name}: expected {2 * rows} rows of {cols} values")
        return False
    values = np.array([[int(v, 16) for v in line] for line in lines[1:]], dtype=np.uint32)
    logits = values[:rows].view(np.float32).astype(np.float64)
    result = values[rows:].view(np.float32).astype(np.float64)
    u = 2.0**-24
    good = True
    worst = 0.0
    for r in range(rows):
        x = logits[r]
        if not np.all(np.isfinite(x)):
            print(f"{path.name}: row {r} has logits that are not finite")
            return False
        m = x.max()
        d = np.abs(np.float32(x) - np.float32(m)).astype(np.float64)
        q = np.exp(x - m) / np.exp(x - m).sum()
        bound = q * (np.abs(x - m) + d.max() + reduction_depth(cols) + 16) * u + 2.0**-146
        error = np.abs(result[r] - q)
        worst = max(worst, float((error / bound).max()))
        if np.any(error > bound) or not np.all(np.isfinite(result[r])):
            c = int(np.argmax(error / bound))
            print(f"{path.name}: row {r} column {c} is {result[r][c]!r}, float64 softmax "
                  f"{q[c]!r}, bound {bound[c]:.3g}")
            good = False
    print(f"{path.name}: largest error {worst:.3f} of the bound")
    return good


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=pathlib.Path)
    args = parser.parse_args()
    cvt = sorted(args.folder.glob("*.cvt"))
    smx = sorted(args.folder.glob("*.smx"))
    red = sorted(args.folder.glob("*.red"))
    failures = sum(not check_cvt(path) for path in cvt)
    failures += sum(not check_softmax(path) for path in smx)
    failures += sum(not check_reductions(path) for path in red)
    files = len(cvt) + len(smx) + len(red)
    print(f"{'FAIL' if failures or not files else 'PASS'} cvt_check {len(cvt)} conversion files, "
          f"{len(smx)} softmax files, {len(red)} reduction files, {failures} failing")
    return 1 if failures or not files else 0


if __name__ == "__main__":
    sys.exit(main())
