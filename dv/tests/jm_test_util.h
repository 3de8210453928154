#pragma once

#include <string>
#include <vector>

#include "jm_tb.h"

namespace jm {

constexpr uint64_t kRingBase = 0x10000000;
constexpr uint64_t kCqBase = 0x20000000;
constexpr uint64_t kSourceBase = 0x40000000;
constexpr uint64_t kDestBase = 0x50000000;
constexpr uint64_t kErrorBase = 0x70000000;

inline void start_engine(Tb& tb, uint32_t log2_slots = 6, uint64_t ring = kRingBase,
                         uint64_t cq = kCqBase) {
  tb.setup_ring(ring, log2_slots, cq);
  tb.write_reg(reg::kIntEnable, 0x3FF);
  tb.enable();
}

// bound for a ring whose work is about this many array rows or memory beats
inline uint64_t budget(uint64_t work) { return 20000 + 40 * work; }

inline uint32_t round_up(uint32_t value, uint32_t unit) { return (value + unit - 1) / unit * unit; }

struct GemmShape {
  uint32_t m;
  uint32_t n;
  uint32_t k;
  uint8_t a_fmt;
  uint8_t b_fmt;
};

// load A and B, multiply, store C; returns false when it does not fit the scratchpad
bool run_gemm(Tb& tb, const GemmShape& shape, const std::string& dump_name, int fill = -1);

std::string shape_text(const GemmShape& shape);

}  // namespace jm
