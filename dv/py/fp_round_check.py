#!/usr/bin/env python3
import argparse
import pathlib
import sys

import softfloatpy as sf

CANONICAL_NAN = 0x7FC00000
SPECIALS = {CANONICAL_NAN, 0x7F800000, 0xFF800000}
F128_BIAS = 16383
F128_FRACTION = 112


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def exact_f128(negative, magnitude, exponent):
    # magnitude x 2^exponent packed into binary128 without rounding
    if magnitude == 0:
        return sf.Float128.from_bytes(bytes(16))
    length = magnitude.bit_length()
    if length > F128_FRACTION + 1:
        raise ValueError(f"magnitude of {length} bits does not fit binary128")
    fraction = (magnitude << (F128_FRACTION + 1 - length)) & ((1 << F128_FRACTION) - 1)
    biased = exponent + length - 1 + F128_BIAS
    if not 0 < biased < 0x7FFF:
        raise ValueError(f"exponent {exponent} outside binary128")
    packed = (int(negative) << 127) | (biased << F128_FRACTION) | fraction
    return sf.Float128.from_bytes(packed.to_bytes(16, "big"))


def check_line(fields):
    if fields[0] == "block" and len(fields) == 5:
        negative, magnitude, exponent = fields[1] == "1", int(fields[2], 16), int(fields[3])
        want = bits_of(sf.f128_to_f32(exact_f128(negative, magnitude, exponent)))
        return want, int(fields[4], 16)
    if fields[0] == "add" and len(fields) == 4:
        result = sf.f32_add(f32(int(fields[1], 16)), f32(int(fields[2], 16)))
        want = CANONICAL_NAN if sf.f32_is_nan(result) else bits_of(result)
        return want, int(fields[3], 16)
    if fields[0] == "special" and len(fields) == 2:
        got = int(fields[1], 16)
        return (got if got in SPECIALS else CANONICAL_NAN), got
    raise ValueError("unparsed line")


def check(path):
    counts = {"block": 0, "add": 0, "special": 0}
    failures = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        try:
            want, got = check_line(fields)
        except (ValueError, IndexError) as error:
            print(f"{path.name}:{number}: {error}: {line!r}")
            return False, counts
        counts[fields[0]] += 1
        if want != got:
            failures += 1
            if failures <= 5:
                print(f"{path.name}:{number}: {line.strip()} gives 0x{got:08x}, "
                      f"SoftFloat 0x{want:08x}")
    if failures:
        print(f"{path.name}: {failures} roundings differ")
    if counts["add"] == 0:
        print(f"{path.name}: no accumulator adds")
        return False, counts
    return failures == 0, counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=pathlib.Path)
    args = parser.parse_args()
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    logs = sorted(args.folder.glob("*.fplog"))
    totals = {"block": 0, "add": 0, "special": 0}
    failing = 0
    for path in logs:
        good, counts = check(path)
        failing += not good
        for key in totals:
            totals[key] += counts[key]
    if not logs:
        print(f"no .fplog files in {args.folder}")
    status = "FAIL" if failing or not logs else "PASS"
    print(f"{status} fp_round_check {len(logs)} logs, {totals['block']} block roundings, "
          f"{totals['add']} adds, {totals['special']} special block sums, {failing} failing")
    return 1 if failing or not logs else 0


if __name__ == "__main__":
    sys.exit(main())
