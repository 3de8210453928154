#pragma once

#include <cstdint>
#include <vector>

namespace jm {

enum OutFmt : uint8_t {
  kOutInt32 = 0,
  kOutFp32 = 1,
  kOutBf16 = 2,
  kOutE4m3 = 3,
  kOutE5m2 = 4,
  kOutInt8 = 5,
};

// how an accumulator or source value is read before conversion
enum ValueKind : uint8_t { kKindInt32 = 0, kKindUint32 = 1, kKindFp32 = 2, kKindBf16 = 3 };

constexpr uint32_t kFp32NaN = 0x7FC00000;
constexpr uint32_t kFp32NegInf = 0xFF800000;
constexpr uint32_t kFp32NegZero = 0x80000000;

uint32_t out_bytes(uint8_t out_fmt);

// rounded FP32 arithmetic, every NaN result canonical
uint32_t fp32_from_int(int64_t value);
uint32_t fp32_mul(uint32_t a, uint32_t b);
uint32_t fp32_add(uint32_t a, uint32_t b);
uint32_t fp32_sub(uint32_t a, uint32_t b);
uint32_t fp32_max(uint32_t a, uint32_t b);
bool fp32_is_nan(uint32_t a);

uint32_t to_fp32(uint32_t raw, uint8_t kind);
uint32_t convert_fp32(uint32_t value, uint8_t out_fmt, bool ovf_nan);

// special function through the SFU model; false for a code without a function
bool special_function(uint8_t code, uint32_t x, uint32_t* result);
bool sfu_exp(uint32_t x, uint32_t* result);
bool sfu_reciprocal(uint32_t x, uint32_t* result);

struct OutputStep {
  uint8_t out_fmt = kOutInt32;
  bool ovf_nan = false;
  bool scale = false;
  bool bias = false;
  uint8_t function = 0;
};

// one matmul drain element; false when the special function cannot be evaluated
bool convert_element(uint32_t raw, uint8_t kind, const OutputStep& step, uint32_t scale,
                     uint32_t bias, uint32_t* result);

uint32_t reduce_row(const std::vector<uint32_t>& values, bool maximum);

}  // namespace jm
