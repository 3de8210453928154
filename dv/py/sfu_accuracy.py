#!/usr/bin/env python3
"""FP32 and BF16 error of the SFU model against NumPy float64."""

import argparse
import subprocess
import sys

import numpy as np

GELU_C = np.sqrt(2.0 / np.pi)

# code, name, sweep interval, negative arguments, FP32 and BF16 targets enforced
FUNCTIONS = [
    (1, "exp", (-104.0, 89.0), True, True),
    (2, "tanh", (-20.0, 20.0), True, True),
    (3, "sigmoid", (-110.0, 30.0), True, True),
    (4, "gelu", (-20.0, 20.0), True, False),
    (5, "silu", (-110.0, 110.0), True, False),
    (6, "recip", (-3.0e38, 3.0e38), True, False),
    (7, "rsqrt", (0.0, 3.0e38), False, False),
]

FP32_TARGET = 2.0
BF16_TARGET = 1.0
# the softmax bound of the interface specification takes the reciprocal of normalize at 2 ULP
RECIP_TARGET = 2.0
RECIP_CODE = 6


def reference(name, x):
    with np.errstate(over="ignore", divide="ignore", invalid="ignore"):
        if name == "exp":
            return np.exp(x)
        if name == "tanh":
            return np.tanh(x)
        if name == "sigmoid":
            return 1.0 / (1.0 + np.exp(-x))
        if name == "gelu":
            # 0.5 x (1 + tanh(v)) written as x / (1 + e^-2v) to avoid cancellation in float64
            v = GELU_C * (x + 0.044715 * x * x * x)
            return x / (1.0 + np.exp(-2.0 * v))
        if name == "silu":
            return x / (1.0 + np.exp(-x))
        if name == "recip":
            return 1.0 / x
        return 1.0 / np.sqrt(x)


def boundaries(interval, negative):
    low, high = interval
    top = max(abs(low), abs(high))
    values = [0.0, np.float32(1.0e-45), np.float32(1.17549435e-38)]
    for biased in range(0, 255):
        base = np.uint32(biased << 23)
        for bits in (base, base + np.uint32(1), base + np.uint32(0x7FFFFF)):
            value = np.array([bits], dtype=np.uint32).view(np.float32)[0]
            if value <= top:
                values.append(value)
    special = [88.72283, 88.72284, -87.33654, -87.33655, -103.27893, -103.97208, -103.97209,
               2.0 ** -12, 0.5, 16.0, 9.0, 9.1, 17.3, 13.0]
    values += [np.float32(v) for v in special if low <= v <= high]
    values = np.array(values, dtype=np.float32)
    values = np.concatenate([values, np.nextafter(values, np.float32(np.inf)),
                             np.nextafter(values, np.float32(-np.inf))])
    values = values[np.abs(values) <= top]
    if negative:
        values = np.concatenate([values, -values])
    else:
        values = values[values >= 0]
    return values.astype(np.float32)


def sweep(interval, negative, points, rng):
    low, high = interval
    half = points // 2
    linear = rng.uniform(low, high, half).astype(np.float32)
    top = max(abs(low), abs(high))
    top_bits = np.array([top], dtype=np.float32).view(np.uint32)[0]
    bits = rng.integers(0, int(top_bits) + 1, 2 * points, dtype=np.uint64).astype(np.uint32)
    if negative:
        bits |= (rng.integers(0, 2, 2 * points, dtype=np.uint32) << 31).astype(np.uint32)
    logarithmic = bits.view(np.float32)
    logarithmic = logarithmic[(logarithmic >= low) & (logarithmic <= high)][:points - half]
    return np.concatenate([linear, logarithmic])


def run_model(binary, code, args):
    result = subprocess.run([binary, str(code)], input=args.astype(np.float32).view("<u4").tobytes(),
                            capture_output=True, check=True)
    return np.frombuffer(result.stdout, dtype="<u4").view(np.float32)


def ulp(reference_value, mantissa_bits):
    magnitude = np.abs(reference_value)
    with np.errstate(divide="ignore"):
        exponent = np.floor(np.log2(np.where(magnitude > 0, magnitude, 1.0)))
    exponent = np.maximum(exponent, -126.0)
    return np.exp2(exponent - mantissa_bits)


def to_bf16(values):
    bits = values.astype(np.float32).view(np.uint32).astype(np.uint64)
    rounded = (bits + 0x7FFF + ((bits >> 16) & 1)) & 0xFFFF0000
    nan = np.isnan(values)
    out = rounded.astype(np.uint32).view(np.float32)
    out[nan] = np.nan
    return out


def errors(out, ref, mantissa_bits, overflow):
    out64 = out.astype(np.float64)
    with np.errstate(invalid="ignore"):
        error = np.abs(out64 - ref) / ulp(ref, mantissa_bits)
    both_inf = np.isinf(out64) & (np.abs(ref) >= overflow) & (np.sign(out64) == np.sign(ref))
    error[both_inf] = 0.0
    both_nan = np.isnan(out64) & np.isnan(ref)
    error[both_nan] = 0.0
    error[np.isnan(error)] = np.inf
    return error


def to_fp32(values):
    return values.astype(np.float32).astype(np.float64)


# Row values of normalize, half of them softmax row sums from 1 to 2^17 and half random FP32
# encodings of either sign, each with an x between 0 and v as a softmax numerator is.
def normalize(binary, points, rng):
    half = points // 2
    sums = to_fp32(rng.uniform(1.0, 2.0 ** 17, half))
    bits = rng.integers(1, 0x7F800000, points - half, dtype=np.uint64).astype(np.uint32)
    bits |= (rng.integers(0, 2, points - half, dtype=np.uint32) << 31).astype(np.uint32)
    v = np.concatenate([sums, bits.view(np.float32).astype(np.float64)]).astype(np.float32)
    reciprocal = run_model(binary, RECIP_CODE, v)
    x = (rng.uniform(0.0, 1.0, len(v)) * v.astype(np.float64)).astype(np.float32)
    with np.errstate(over="ignore", divide="ignore", invalid="ignore", under="ignore"):
        product = (x * reciprocal).astype(np.float32)
        recip_ref = 1.0 / v.astype(np.float64)
        product_ref = x.astype(np.float64) / v.astype(np.float64)
    # 1/v beyond the FP32 range is compared by its infinity or zero
    recip_error = errors(reciprocal, recip_ref, 23, (2.0 - 2.0 ** -24) * 2.0 ** 127)
    product_error = errors(product, product_ref, 23, (2.0 - 2.0 ** -24) * 2.0 ** 127)
    # the product is measured where 1/v is a normal number
    magnitude = np.abs(v.astype(np.float64))
    normal = (magnitude > 2.0 ** -128) & (magnitude <= 2.0 ** 126)
    return v, recip_error, product_error[normal]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--model", required=True, help="sweep binary built from the C++ model")
    parser.add_argument("--points", type=int, default=1_000_000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    fp32_overflow = (2.0 - 2.0 ** -24) * 2.0 ** 127
    bf16_overflow = (2.0 - 2.0 ** -8) * 2.0 ** 127
    failed = False
    print(f"{'function':8} {'points':>8} {'fp32 max ulp':>13} {'at argument':>16} "
          f"{'rmse':>12} {'bf16 max ulp':>13}")
    misses = []
    for code, name, interval, negative, enforced in FUNCTIONS:
        swept = sweep(interval, negative, args.points, rng)
        if len(swept) != args.points:
            print(f"ERROR: {name} sweep has {len(swept)} points")
            return 1
        x = np.concatenate([swept, boundaries(interval, negative)])
        out = run_model(args.model, code, x)
        ref = reference(name, x.astype(np.float64))
        fp32_error = errors(out, ref, 23, fp32_overflow)
        bf16_error = errors(to_bf16(out), ref, 7, bf16_overflow)
        finite = np.isfinite(ref) & np.isfinite(out)
        rmse = np.sqrt(np.mean((out[finite].astype(np.float64) - ref[finite]) ** 2))
        worst = int(np.argmax(fp32_error))
        print(f"{name:8} {len(x):8d} {fp32_error[worst]:13.3f} {float(x[worst]):16.9g} "
              f"{rmse:12.4e} {bf16_error.max():13.3f}")
        for label, error, target in (("fp32", fp32_error, FP32_TARGET), ("bf16", bf16_error, BF16_TARGET)):
            over = error > target
            if over.any():
                index = int(np.argmax(error))
                misses.append(f"MISS {name} {label}: {int(over.sum())} points over {target:g} ulp, "
                              f"max {error[index]:.3f} ulp at {float(x[index]):.9g} "
                              f"(0x{x[index:index + 1].view(np.uint32)[0]:08X}), "
                              f"result {float(out[index]):.9g}, reference {ref[index]:.9g}")
                failed = failed or enforced

    v, recip_error, product_error = normalize(args.model, args.points, rng)
    worst = int(np.argmax(recip_error))
    print(f"normalize: reciprocal of {len(v)} row values, max {recip_error[worst]:.3f} ulp "
          f"at {float(v[worst]):.9g}")
    print(f"normalize: x (1/v) rounded to FP32 for the {len(product_error)} values with 1/v normal, "
          f"max {product_error.max():.3f} ulp of x/v")
    if recip_error[worst] > RECIP_TARGET:
        misses.append(f"MISS normalize reciprocal: {int((recip_error > RECIP_TARGET).sum())} points over "
                      f"{RECIP_TARGET:g} ulp, max {recip_error[worst]:.3f} ulp at {float(v[worst]):.9g}")
        failed = True

    for line in misses:
        print(line)
    if failed:
        print("sfu-accuracy: FAILED, exp, tanh, sigmoid or the reciprocal of normalize misses its target")
        return 1
    print("sfu-accuracy: passed" if not misses else "sfu-accuracy: passed, misses listed above are not enforced")
    return 0


if __name__ == "__main__":
    sys.exit(main())
