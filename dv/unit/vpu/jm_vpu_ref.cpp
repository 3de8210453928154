#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstring>
#include <vector>

namespace {

uint32_t bits_of(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

float float_of(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, sizeof value);
  return value;
}

}  // namespace

extern "C" unsigned jm_ref_fp32_mul(unsigned a, unsigned b) {
  float product = float_of(a) * float_of(b);
  if (std::isnan(product)) return 0x7FC00000u;
  return bits_of(product);
}

namespace {

struct FpFormat {
  int man_bits;
  int bias;
  int code_bits;
  double max_finite;
};

// largest finite values written out rather than derived from the codes
const FpFormat kBf16 = {7, 127, 16, 3.3895313892515355e38};
const FpFormat kE4m3 = {3, 7, 8, 448.0};
const FpFormat kE5m2 = {2, 15, 8, 57344.0};

uint32_t encode_fp(double value, const FpFormat &format, bool ovf_nan, uint32_t nan_code,
                   uint32_t inf_code) {
  uint32_t sign = std::signbit(value) ? 1u : 0u;
  uint32_t sign_bit = sign << (format.code_bits - 1);
  double magnitude = std::fabs(value);
  uint32_t max_code = 0;
  if (format.code_bits == 16) max_code = 0x7F7F;
  if (format.bias == 7) max_code = 0x7E;
  if (format.bias == 15) max_code = 0x7B;
  auto overflow = [&]() -> uint32_t {
    if (!ovf_nan) return sign_bit | max_code;
    if (inf_code == 0) return nan_code;
    return sign_bit | inf_code;
  };
  if (std::isinf(magnitude)) return overflow();
  if (magnitude == 0.0) return sign_bit;
  int exponent;
  std::frexp(magnitude, &exponent);
  int unbiased = exponent - 1;
  int min_normal = 1 - format.bias;
  int step = std::max(unbiased, min_normal) - format.man_bits;
  double units = std::nearbyint(std::ldexp(magnitude, -step));
  double rounded = std::ldexp(units, step);
  if (rounded > format.max_finite) return overflow();
  if (rounded == 0.0) return sign_bit;
  if (rounded < std::ldexp(1.0, min_normal)) return sign_bit | uint32_t(units);
  std::frexp(rounded, &exponent);
  int rounded_exp = exponent - 1;
  double fraction = std::ldexp(rounded, -rounded_exp) - 1.0;
  uint32_t mantissa = uint32_t(std::ldexp(fraction, format.man_bits));
  return sign_bit | (uint32_t(rounded_exp + format.bias) << format.man_bits) | mantissa;
}

}  // namespace

// in_fmt: 0 INT32, 1 UINT32, 2 FP32, 3 BF16; out_fmt per the output format codes
extern "C" unsigned jm_ref_convert(unsigned in_fmt, unsigned out_fmt, unsigned ovf_nan,
                                   unsigned raw) {
  if (out_fmt == 0) return raw;
  float value;
  switch (in_fmt) {
    case 0: value = float(int32_t(raw)); break;
    case 1: value = float(uint32_t(raw)); break;
    case 3: value = float_of(raw << 16); break;
    default: value = float_of(raw); break;
  }
  bool nan_mode = ovf_nan != 0;
  if (std::isnan(value)) {
    switch (out_fmt) {
      case 1: return 0x7FC00000u;
      case 2: return 0x7FC0u;
      case 3: return 0x7Fu;
      case 4: return 0x7Eu;
      default: return nan_mode ? 0x80u : 0x00u;
    }
  }
  double wide = value;
  switch (out_fmt) {
    case 1:
      if (std::isinf(value) && !nan_mode) return std::signbit(value) ? 0xFF7FFFFFu : 0x7F7FFFFFu;
      return bits_of(value);
    case 2: return encode_fp(wide, kBf16, nan_mode, 0x7FC0u, 0x7F80u);
    case 3: return encode_fp(wide, kE4m3, nan_mode, 0x7Fu, 0);
    case 4: return encode_fp(wide, kE5m2, nan_mode, 0x7Eu, 0x7Cu);
    default: {
      if (std::isinf(wide)) return nan_mode ? 0x80u : (std::signbit(wide) ? 0x80u : 0x7Fu);
      double rounded = std::nearbyint(wide);
      if (rounded > 127.0) return nan_mode ? 0x80u : 0x7Fu;
      if (rounded < -128.0) return 0x80u;
      return uint32_t(int32_t(rounded)) & 0xFFu;
    }
  }
}

namespace {

std::vector<uint32_t> row_values;

uint32_t combine(uint32_t a, uint32_t b, bool max) {
  float x = float_of(a);
  float y = float_of(b);
  if (std::isnan(x) || std::isnan(y)) return 0x7FC00000u;
  if (!max) {
    float sum = x + y;
    return std::isnan(sum) ? 0x7FC00000u : bits_of(sum);
  }
  if (x == y && x == 0.0f) return std::signbit(x) ? b : a;
  return x >= y ? a : b;
}

}  // namespace

extern "C" void jm_ref_row_push(unsigned value) { row_values.push_back(value); }

// chunks of 16 with fills, a balanced tree per chunk, four partials, (p0 op p1) op (p2 op p3)
extern "C" unsigned jm_ref_row_reduce(unsigned is_max) {
  bool max = is_max != 0;
  uint32_t fill = max ? 0xFF800000u : 0x80000000u;
  size_t chunks = (row_values.size() + 15) / 16;
  uint32_t partial[4] = {fill, fill, fill, fill};
  for (size_t j = 0; j < chunks; j++) {
    uint32_t level[16];
    for (size_t i = 0; i < 16; i++) {
      size_t col = 16 * j + i;
      level[i] = col < row_values.size() ? row_values[col] : fill;
    }
    for (size_t width = 16; width > 1; width /= 2)
      for (size_t i = 0; i < width / 2; i++) level[i] = combine(level[2 * i], level[2 * i + 1], max);
    partial[j % 4] = j < 4 ? level[0] : combine(partial[j % 4], level[0], max);
  }
  row_values.clear();
  return combine(combine(partial[0], partial[1], max), combine(partial[2], partial[3], max), max);
}
