#pragma once

#include <cstring>
#include <string>
#include <vector>

#include "jm_model_cvt.h"
#include "jm_test_util.h"

namespace jm {

constexpr uint8_t kPostRowMax = 0x01;
constexpr uint8_t kPostRowSum = 0x02;
constexpr uint8_t kPostSubExp = 0x04;
constexpr uint8_t kPostNormalize = 0x08;
constexpr uint8_t kPostScale = 0x10;
constexpr uint8_t kPostBias = 0x20;

constexpr uint8_t kOutputOvfNan = 0x10;
constexpr uint8_t kOutputScale = 0x20;
constexpr uint8_t kOutputBias = 0x40;

struct PostArgs {
  uint8_t flags = 0;
  uint8_t in_fmt = kKindFp32;
  uint8_t out_fmt = kOutFp32;
  uint8_t function = 0;
  bool ovf_nan = false;
  uint32_t rows = 1;
  uint32_t cols = 1;
  uint32_t src = 0;
  uint32_t dst = 0;
  uint32_t src_stride = 0;
  uint32_t dst_stride = 0;
  uint32_t row_value = 0;
  uint32_t red = 0;
  uint32_t vec = 0;
};

Cmd cmd_post_full(uint16_t tag, const PostArgs& a);

inline uint32_t bits_of(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, 4);
  return bits;
}

inline uint32_t pow2(int exponent) {
  if (exponent >= -126) return uint32_t(exponent + 127) << 23;
  return 1u << (exponent + 149);
}

std::vector<uint8_t> words(const std::vector<uint32_t>& values, uint32_t bytes_each = 4);

// a ring of loads, computations and stores, run in batches and checked against the model
class Flow {
 public:
  explicit Flow(Tb& tb);

  void load(uint32_t spad_addr, const std::vector<uint8_t>& data, uint32_t row_bytes = 0,
            uint32_t spad_stride = 0);
  uint64_t store(uint32_t spad_addr, uint32_t row_bytes, uint32_t rows = 1, uint32_t spad_stride = 0);
  void add(const Cmd& cmd, uint64_t work = 0);
  uint16_t tag() { return next_tag_++; }
  // the model's state after what was added, without touching the design or tb.model
  Model preview();
  // runs what was added and compares; false when the design failed a command the model ran
  bool run();

  Tb& tb;

 private:
  std::vector<Cmd> pending_;
  uint64_t work_ = 0;
  uint64_t next_source_ = kSourceBase;
  uint64_t next_dest_ = kDestBase;
  uint16_t next_tag_ = 1;
};

}  // namespace jm
