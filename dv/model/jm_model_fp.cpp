#include "jm_model_fp.h"

#include <algorithm>

namespace jm {

namespace {

using u128 = unsigned __int128;
using s128 = __int128;

// products are placed on a grid of 2^-32, the smallest E5M2 x E5M2 product
constexpr int kGridExponent = -32;
constexpr int kAlignLimit = 80;

int bit_length(u128 value) {
  int length = 0;
  uint64_t high = uint64_t(value >> 64);
  if (high) {
    length = 64;
    value = high;
  }
  uint64_t low = uint64_t(value);
  return low ? length + 64 - __builtin_clzll(low) : length;
}

struct F32Parts {
  bool negative;
  bool nan;
  bool inf;
  uint32_t magnitude;
  int exponent;
};

F32Parts split_f32(uint32_t bits) {
  F32Parts parts{};
  parts.negative = bits >> 31;
  uint32_t biased = (bits >> 23) & 0xFF;
  uint32_t fraction = bits & 0x7FFFFF;
  parts.nan = biased == 0xFF && fraction != 0;
  parts.inf = biased == 0xFF && fraction == 0;
  if (biased == 0) {
    parts.magnitude = fraction;
    parts.exponent = -149;
  } else {
    parts.magnitude = fraction | 0x800000;
    parts.exponent = int(biased) - 150;
  }
  return parts;
}

void print_u128(std::FILE* log, u128 value) {
  std::fprintf(log, "%llx%016llx", (unsigned long long)(value >> 64), (unsigned long long)value);
}

struct BlockSum {
  bool nan;
  bool plus_inf;
  bool minus_inf;
  bool zero_times_inf;
  s128 sum;
};

}  // namespace

FpElement decode_element(uint8_t format, uint8_t code) {
  FpElement element{};
  switch (format) {
    case kFmtE4m3: {
      uint32_t exponent = (code >> 3) & 0xF;
      uint32_t mantissa = code & 0x7;
      element.negative = code >> 7;
      element.nan = exponent == 0xF && mantissa == 0x7;
      element.magnitude = exponent ? mantissa | 0x8 : mantissa;
      element.exponent = exponent ? int(exponent) - 10 : -9;
      break;
    }
    case kFmtE5m2: {
      uint32_t exponent = (code >> 2) & 0x1F;
      uint32_t mantissa = code & 0x3;
      element.negative = code >> 7;
      element.nan = exponent == 0x1F && mantissa != 0;
      element.inf = exponent == 0x1F && mantissa == 0;
      element.magnitude = exponent ? mantissa | 0x4 : mantissa;
      element.exponent = exponent ? int(exponent) - 17 : -16;
      break;
    }
    case kFmtE2m1: {
      uint32_t exponent = (code >> 1) & 0x3;
      uint32_t mantissa = code & 0x1;
      element.negative = (code >> 3) & 1;
      element.magnitude = exponent ? mantissa | 0x2 : mantissa;
      element.exponent = exponent ? int(exponent) - 2 : -1;
      break;
    }
    default:
      element.nan = true;
      break;
  }
  if (element.nan || element.inf) element.magnitude = 0;
  return element;
}

uint32_t round_f32(bool negative, u128 magnitude, int exponent) {
  uint32_t sign = negative ? 0x80000000u : 0;
  if (magnitude == 0) return sign;

  int length = bit_length(magnitude);
  int top = exponent + length - 1;
  int lsb = std::max(top - 23, -149);
  int shift = lsb - exponent;

  u128 kept;
  if (shift <= 0) {
    kept = magnitude << -shift;
  } else if (shift > length) {
    kept = 0;
  } else {
    kept = shift >= 128 ? 0 : magnitude >> shift;
    u128 rest = shift >= 128 ? magnitude : magnitude & ((u128(1) << shift) - 1);
    u128 half = u128(1) << (shift - 1);
    if (rest > half || (rest == half && (kept & 1))) kept++;
  }
  if (kept >> 24) {
    kept >>= 1;
    lsb++;
  }

  if (kept < 0x800000) return sign | uint32_t(kept);
  int biased = lsb + 150;
  if (biased >= 0xFF) return sign | kF32PlusInf;
  return sign | uint32_t(biased) << 23 | (uint32_t(kept) & 0x7FFFFF);
}

uint32_t add_f32(uint32_t a, uint32_t b) {
  F32Parts x = split_f32(a);
  F32Parts y = split_f32(b);
  if (x.nan || y.nan) return kF32Nan;
  if (x.inf && y.inf) return x.negative == y.negative ? a : kF32Nan;
  if (x.inf) return a;
  if (y.inf) return b;
  if (x.magnitude == 0 && y.magnitude == 0) return (x.negative && y.negative) ? 0x80000000u : 0;
  if (y.magnitude == 0) return a;
  if (x.magnitude == 0) return b;

  if (x.exponent < y.exponent) std::swap(x, y);
  // an operand more than kAlignLimit places below the other only decides the rounding direction,
  // so it is replaced by the smallest nonzero value of its sign on that grid
  int distance = x.exponent - y.exponent;
  int exponent = y.exponent;
  s128 large = s128(x.magnitude);
  s128 small = s128(y.magnitude);
  if (distance > kAlignLimit) {
    distance = kAlignLimit;
    exponent = x.exponent - kAlignLimit;
    small = 1;
  }
  large <<= distance;
  s128 sum = (x.negative ? -large : large) + (y.negative ? -small : small);
  if (sum == 0) return 0;
  bool negative = sum < 0;
  return round_f32(negative, u128(negative ? -sum : sum), exponent);
}

std::vector<uint32_t> fp_gemm(const FpGemm& gemm, std::FILE* log) {
  uint32_t blocks = gemm.blocks();
  std::vector<FpElement> a(gemm.a.size());
  std::vector<FpElement> b(gemm.b.size());
  for (size_t i = 0; i < a.size(); i++) a[i] = decode_element(gemm.a_fmt, gemm.a[i]);
  for (size_t i = 0; i < b.size(); i++) b[i] = decode_element(gemm.b_fmt, gemm.b[i]);

  std::vector<uint32_t> c(size_t(gemm.m) * gemm.n, 0);
  for (uint32_t m = 0; m < gemm.m; m++) {
    for (uint32_t n = 0; n < gemm.n; n++) {
      uint32_t acc = 0;
      for (uint32_t j = 0; j < blocks; j++) {
        uint32_t k_end = std::min(gemm.k, (j + 1) * kBlockK);
        BlockSum block{};
        for (uint32_t k = j * kBlockK; k < k_end; k++) {
          const FpElement& x = a[size_t(m) * gemm.k + k];
          const FpElement& y = b[size_t(k) * gemm.n + n];
          if (x.nan || y.nan) {
            block.nan = true;
            continue;
          }
          bool negative = x.negative != y.negative;
          if (x.inf || y.inf) {
            if ((x.inf && !y.inf && y.magnitude == 0) || (y.inf && !x.inf && x.magnitude == 0))
              block.zero_times_inf = true;
            else if (negative)
              block.minus_inf = true;
            else
              block.plus_inf = true;
            continue;
          }
          int shift = x.exponent + y.exponent - kGridExponent;
          s128 product = s128(x.magnitude * y.magnitude) << shift;
          block.sum += negative ? -product : product;
        }

        uint32_t a_scale = gemm.a_scale.empty() ? kScaleOne : gemm.a_scale[size_t(m) * blocks + j];
        uint32_t b_scale = gemm.b_scale.empty() ? kScaleOne : gemm.b_scale[size_t(n) * blocks + j];
        bool special = true;
        uint32_t rounded;
        if (a_scale == kScaleNan || b_scale == kScaleNan || block.nan || block.zero_times_inf ||
            (block.plus_inf && block.minus_inf)) {
          rounded = kF32Nan;
        } else if (block.plus_inf) {
          rounded = kF32PlusInf;
        } else if (block.minus_inf) {
          rounded = kF32MinusInf;
        } else {
          special = false;
          // an exact zero sum is taken as +0, which accumulation from +0 cannot tell from -0
          int exponent = kGridExponent + int(a_scale) + int(b_scale) - 254;
          bool negative = block.sum < 0;
          u128 magnitude = u128(negative ? -block.sum : block.sum);
          rounded = round_f32(negative, magnitude, exponent);
          if (log) {
            std::fprintf(log, "block %d ", negative ? 1 : 0);
            print_u128(log, magnitude);
            std::fprintf(log, " %d %08x\n", exponent, rounded);
          }
        }
        if (special && log) std::fprintf(log, "special %08x\n", rounded);

        uint32_t sum = add_f32(acc, rounded);
        if (log) std::fprintf(log, "add %08x %08x %08x\n", acc, rounded, sum);
        acc = sum;
      }
      c[size_t(m) * gemm.n + n] = acc;
    }
  }
  return c;
}

}  // namespace jm
