#include "jm_model_cvt.h"

#include <algorithm>

#include "jm_sfu_model.h"

namespace jm {

namespace {

using u128 = unsigned __int128;

struct FloatFmt {
  int frac_bits;
  int bias;
  int emax;
  uint32_t max_frac;
  uint32_t sign_bit;
};

constexpr FloatFmt kFp32 = {23, 127, 127, 0x7FFFFF, 0x80000000u};
constexpr FloatFmt kBf16 = {7, 127, 127, 0x7F, 0x8000u};
constexpr FloatFmt kE4m3 = {3, 7, 8, 6, 0x80u};
constexpr FloatFmt kE5m2 = {2, 15, 15, 3, 0x80u};

// value = sig x 2^exp
struct Exact {
  bool sign;
  u128 sig;
  int exp;
};

int msb(u128 value) {
  uint64_t high = uint64_t(value >> 64);
  if (high) return 127 - __builtin_clzll(high);
  return 63 - __builtin_clzll(uint64_t(value));
}

// round to a multiple of 2^quantum, ties to even
u128 round_at(u128 sig, int exp, int quantum) {
  int shift = quantum - exp;
  if (shift <= 0) return sig << -shift;
  if (shift > msb(sig) + 1) return 0;
  u128 kept = sig >> shift;
  u128 rest = sig & ((u128(1) << shift) - 1);
  u128 half = u128(1) << (shift - 1);
  if (rest > half || (rest == half && (kept & 1))) kept++;
  return kept;
}

struct Rounded {
  bool overflow;
  uint32_t bits;
};

// overflow is judged on the result rounded with an unbounded exponent
Rounded round_float(const FloatFmt& fmt, const Exact& value) {
  uint32_t sign = value.sign ? fmt.sign_bit : 0;
  if (value.sig == 0) return {false, sign};
  int emin = 1 - fmt.bias;
  int top = msb(value.sig) + value.exp;
  int quantum = std::max(top, emin) - fmt.frac_bits;
  u128 kept = round_at(value.sig, value.exp, quantum);
  if (kept == 0) return {false, sign};
  if (kept >> (fmt.frac_bits + 1)) {
    kept >>= 1;
    quantum++;
  }
  uint32_t implicit = 1u << fmt.frac_bits;
  if (kept < implicit) return {false, sign | uint32_t(kept)};
  int exponent = quantum + fmt.frac_bits;
  uint32_t frac = uint32_t(kept) - implicit;
  if (exponent > fmt.emax || (exponent == fmt.emax && frac > fmt.max_frac)) return {true, sign};
  return {false, sign | uint32_t(exponent + fmt.bias) << fmt.frac_bits | frac};
}

enum Class { kZero, kFinite, kInf, kNaN };

Class classify(uint32_t a) {
  uint32_t biased = (a >> 23) & 0xFF;
  uint32_t frac = a & 0x7FFFFF;
  if (biased == 0xFF) return frac ? kNaN : kInf;
  if (biased == 0 && frac == 0) return kZero;
  return kFinite;
}

Exact unpack(uint32_t a) {
  uint32_t biased = (a >> 23) & 0xFF;
  uint32_t frac = a & 0x7FFFFF;
  Exact value{bool(a >> 31), frac, -149};
  if (biased) {
    value.sig = frac | 0x800000u;
    value.exp = int(biased) - 150;
  }
  return value;
}

uint32_t round_fp32(const Exact& value) {
  Rounded rounded = round_float(kFp32, value);
  if (rounded.overflow) return (value.sign ? 0x80000000u : 0) | 0x7F800000u;
  return rounded.bits;
}

uint32_t largest(uint8_t out_fmt) {
  switch (out_fmt) {
    case kOutFp32:
      return 0x7F7FFFFF;
    case kOutBf16:
      return 0x7F7F;
    case kOutE4m3:
      return 0x7E;
    case kOutE5m2:
      return 0x7B;
    default:
      return 0x7F;
  }
}

uint32_t nan_code(uint8_t out_fmt, bool ovf_nan) {
  switch (out_fmt) {
    case kOutFp32:
      return kFp32NaN;
    case kOutBf16:
      return 0x7FC0;
    case kOutE4m3:
      return 0x7F;
    case kOutE5m2:
      return 0x7E;
    default:
      return ovf_nan ? 0x80 : 0x00;
  }
}

uint32_t sign_bit(uint8_t out_fmt) {
  switch (out_fmt) {
    case kOutFp32:
      return 0x80000000u;
    case kOutBf16:
      return 0x8000;
    default:
      return 0x80;
  }
}

// saturation keeps the sign, so INT8 saturates to -128 below the range
uint32_t overflow_code(uint8_t out_fmt, bool negative, bool ovf_nan) {
  if (out_fmt == kOutInt8) {
    if (ovf_nan) return 0x80;
    return negative ? 0x80 : 0x7F;
  }
  uint32_t sign = negative ? sign_bit(out_fmt) : 0;
  if (!ovf_nan) return sign | largest(out_fmt);
  switch (out_fmt) {
    case kOutFp32:
      return sign | 0x7F800000u;
    case kOutBf16:
      return sign | 0x7F80;
    case kOutE5m2:
      return sign | 0x7C;
    default:
      return nan_code(out_fmt, true);
  }
}

uint32_t convert_int8(const Exact& value, bool ovf_nan) {
  if (value.sig == 0) return 0;
  int top = msb(value.sig) + value.exp;
  if (top > 8) return overflow_code(kOutInt8, value.sign, ovf_nan);
  u128 kept = round_at(value.sig, value.exp, 0);
  int64_t integer = value.sign ? -int64_t(kept) : int64_t(kept);
  if (integer < -128 || integer > 127) return overflow_code(kOutInt8, value.sign, ovf_nan);
  return uint32_t(integer) & 0xFF;
}

}  // namespace

uint32_t out_bytes(uint8_t out_fmt) {
  static const uint32_t kBytes[6] = {4, 4, 2, 1, 1, 1};
  return out_fmt < 6 ? kBytes[out_fmt] : 4;
}

bool fp32_is_nan(uint32_t a) { return classify(a) == kNaN; }

uint32_t fp32_from_int(int64_t value) {
  Exact exact{value < 0, u128(value < 0 ? -value : value), 0};
  return round_fp32(exact);
}

uint32_t fp32_mul(uint32_t a, uint32_t b) {
  Class class_a = classify(a);
  Class class_b = classify(b);
  uint32_t sign = (a ^ b) & 0x80000000u;
  if (class_a == kNaN || class_b == kNaN) return kFp32NaN;
  if ((class_a == kInf && class_b == kZero) || (class_a == kZero && class_b == kInf))
    return kFp32NaN;
  if (class_a == kInf || class_b == kInf) return sign | 0x7F800000u;
  if (class_a == kZero || class_b == kZero) return sign;
  Exact x = unpack(a);
  Exact y = unpack(b);
  return round_fp32(Exact{sign != 0, x.sig * y.sig, x.exp + y.exp});
}

// the smaller operand is shifted left into a 60-bit margin below the larger one. Past that
// margin it is below 2^-59 of the larger, which then is the rounded sum
uint32_t fp32_add(uint32_t a, uint32_t b) {
  Class class_a = classify(a);
  Class class_b = classify(b);
  if (class_a == kNaN || class_b == kNaN) return kFp32NaN;
  if (class_a == kInf && class_b == kInf) return a == b ? a : kFp32NaN;
  if (class_a == kInf) return a;
  if (class_b == kInf) return b;
  if (class_a == kZero && class_b == kZero) return a == b ? a : 0;
  if (class_a == kZero) return b;
  if (class_b == kZero) return a;

  Exact x = unpack(a);
  Exact y = unpack(b);
  uint32_t larger = a;
  if (y.exp > x.exp) {
    std::swap(x, y);
    larger = b;
  }
  int diff = x.exp - y.exp;
  if (diff > 60) return larger;
  constexpr int kMargin = 60;
  u128 big = x.sig << kMargin;
  u128 small = y.sig << (kMargin - diff);
  int exp = x.exp - kMargin;
  if (x.sign == y.sign) return round_fp32(Exact{x.sign, big + small, exp});
  if (big == small) return 0;
  if (big > small) return round_fp32(Exact{x.sign, big - small, exp});
  return round_fp32(Exact{y.sign, small - big, exp});
}

uint32_t fp32_sub(uint32_t a, uint32_t b) {
  if (classify(b) == kNaN) return kFp32NaN;
  return fp32_add(a, b ^ 0x80000000u);
}

uint32_t fp32_max(uint32_t a, uint32_t b) {
  if (fp32_is_nan(a) || fp32_is_nan(b)) return kFp32NaN;
  auto key = [](uint32_t v) { return (v >> 31) ? ~v : (v | 0x80000000u); };
  return key(a) >= key(b) ? a : b;
}

uint32_t to_fp32(uint32_t raw, uint8_t kind) {
  switch (kind) {
    case kKindInt32:
      return fp32_from_int(int32_t(raw));
    case kKindUint32:
      return fp32_from_int(int64_t(raw));
    case kKindBf16:
      return (raw & 0xFFFF) << 16;
    default:
      return raw;
  }
}

uint32_t convert_fp32(uint32_t value, uint8_t out_fmt, bool ovf_nan) {
  Class value_class = classify(value);
  bool negative = value >> 31;
  if (value_class == kNaN) return nan_code(out_fmt, ovf_nan);
  if (value_class == kInf) return overflow_code(out_fmt, negative, ovf_nan);
  if (out_fmt == kOutFp32) return value;
  if (out_fmt == kOutInt8) return value_class == kZero ? 0 : convert_int8(unpack(value), ovf_nan);

  const FloatFmt& fmt = out_fmt == kOutBf16 ? kBf16 : out_fmt == kOutE4m3 ? kE4m3 : kE5m2;
  Exact exact = unpack(value);
  if (value_class == kZero) exact.sig = 0;
  Rounded rounded = round_float(fmt, exact);
  if (rounded.overflow) return overflow_code(out_fmt, negative, ovf_nan);
  return rounded.bits;
}

bool special_function(uint8_t code, uint32_t x, uint32_t* result) {
  if (code == 0) {
    *result = x;
    return true;
  }
  if (code > uint8_t(SfuFn::kRsqrt)) return false;
  *result = sfu_eval(SfuFn(code), x);
  return true;
}

bool sfu_exp(uint32_t x, uint32_t* result) {
  *result = sfu_eval(SfuFn::kExp, x);
  return true;
}

bool sfu_reciprocal(uint32_t x, uint32_t* result) {
  *result = sfu_eval(SfuFn::kRecip, x);
  return true;
}

bool convert_element(uint32_t raw, uint8_t kind, const OutputStep& step, uint32_t scale,
                     uint32_t bias, uint32_t* result) {
  if (step.out_fmt == kOutInt32) {
    *result = raw;
    return true;
  }
  uint32_t value = to_fp32(raw, kind);
  if (step.scale) value = fp32_mul(value, scale);
  if (step.bias) value = fp32_add(value, bias);
  if (!special_function(step.function, value, &value)) return false;
  *result = convert_fp32(value, step.out_fmt, step.ovf_nan);
  return true;
}

uint32_t reduce_row(const std::vector<uint32_t>& values, bool maximum) {
  constexpr size_t kChunk = 16;
  uint32_t fill = maximum ? kFp32NegInf : kFp32NegZero;
  auto op = [maximum](uint32_t a, uint32_t b) { return maximum ? fp32_max(a, b) : fp32_add(a, b); };

  size_t chunks = (values.size() + kChunk - 1) / kChunk;
  uint32_t partial[4] = {fill, fill, fill, fill};
  for (size_t j = 0; j < chunks; j++) {
    uint32_t level[kChunk];
    for (size_t i = 0; i < kChunk; i++) {
      size_t column = j * kChunk + i;
      level[i] = column < values.size() ? values[column] : fill;
    }
    for (size_t width = kChunk; width > 1; width /= 2)
      for (size_t i = 0; i < width / 2; i++) level[i] = op(level[2 * i], level[2 * i + 1]);
    partial[j % 4] = j < 4 ? level[0] : op(partial[j % 4], level[0]);
  }
  return op(op(partial[0], partial[1]), op(partial[2], partial[3]));
}

}  // namespace jm
