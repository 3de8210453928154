#pragma once

#include <cstdint>
#include <cstdio>
#include <vector>

namespace jm {

enum InputFormat : uint8_t {
  kFmtInt8 = 0,
  kFmtUint8 = 1,
  kFmtE4m3 = 2,
  kFmtE5m2 = 3,
  kFmtE2m1 = 4,
};

constexpr uint32_t kBlockK = 32;
constexpr uint32_t kF32Nan = 0x7FC00000;
constexpr uint32_t kF32PlusInf = 0x7F800000;
constexpr uint32_t kF32MinusInf = 0xFF800000;
constexpr uint8_t kScaleNan = 0xFF;
constexpr uint8_t kScaleOne = 127;

inline bool is_fp_format(uint8_t format) { return format >= kFmtE4m3 && format <= kFmtE2m1; }

// value (-1)^negative x magnitude x 2^exponent unless nan or inf
struct FpElement {
  bool nan;
  bool inf;
  bool negative;
  uint32_t magnitude;
  int exponent;
};

// code is one byte for FP8 and the low nibble for E2M1
FpElement decode_element(uint8_t format, uint8_t code);

// one round-to-nearest-even step to binary32 with subnormals and overflow to infinity
uint32_t round_f32(bool negative, unsigned __int128 magnitude, int exponent);

uint32_t add_f32(uint32_t a, uint32_t b);

struct FpGemm {
  uint8_t a_fmt;
  uint8_t b_fmt;
  uint32_t m;
  uint32_t n;
  uint32_t k;
  // element codes, A as M x K and B as K x N, one code a byte
  std::vector<uint8_t> a;
  std::vector<uint8_t> b;
  // E8M0 scales, A as M x blocks and B as N x blocks, empty for an unscaled operand
  std::vector<uint8_t> a_scale;
  std::vector<uint8_t> b_scale;

  uint32_t blocks() const { return (k + kBlockK - 1) / kBlockK; }
};

// FP32 result bits of C as M x N; with a log, every block sum and accumulator add is written to it
std::vector<uint32_t> fp_gemm(const FpGemm& gemm, std::FILE* log = nullptr);

}  // namespace jm
