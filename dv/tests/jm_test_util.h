#pragma once

#include <cstdio>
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

inline void clear_error(Tb& tb) {
  tb.write_reg(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlClearError);
  tb.write_reg(reg::kIntStatus, 0x3FF);
}

struct CmdCase {
  const char* what;
  Cmd cmd;
};

// Runs a ring that may halt and clears the error. A ring that broke a check has its case and
// ring log printed.
inline void run_case(Tb& tb, const std::string& what, const std::vector<Cmd>& ring, uint64_t max_cycles) {
  size_t log_start = tb.ring_log.size();
  int errors_before = tb.errors();
  tb.submit(ring);
  tb.wait_idle(max_cycles);
  tb.compare_with_model();
  clear_error(tb);
  tb.compare_with_model();
  if (tb.errors() != errors_before) {
    tb.note("case: " + what);
    for (size_t i = log_start; i < tb.ring_log.size(); i++) tb.note(tb.ring_log[i]);
  }
}

inline std::vector<Cmd> operator+(std::vector<Cmd> left, const std::vector<Cmd>& right) {
  left.insert(left.end(), right.begin(), right.end());
  return left;
}

// read data late and in a trickle, write path at full speed
inline void slow_reads(Tb& tb) {
  tb.axi.cfg.min_latency = 150;
  tb.axi.cfg.max_latency = 200;
  tb.axi.cfg.arready_rate = 1.0;
  tb.axi.cfg.rvalid_rate = 0.3;
  tb.axi.cfg.awready_rate = 1.0;
  tb.axi.cfg.wready_rate = 1.0;
  tb.axi.cfg.bvalid_rate = 1.0;
}

// one fixed latency for every read and write, with no backpressure
inline void steady_memory(Tb& tb, uint32_t latency) {
  tb.axi.cfg.min_latency = latency;
  tb.axi.cfg.max_latency = latency;
  tb.axi.cfg.arready_rate = 1.0;
  tb.axi.cfg.awready_rate = 1.0;
  tb.axi.cfg.wready_rate = 1.0;
  tb.axi.cfg.rvalid_rate = 1.0;
  tb.axi.cfg.bvalid_rate = 1.0;
}

inline void fast_memory(Tb& tb) {
  tb.axi.cfg = AxiMemCfg{};
  tb.axi.cfg.max_latency = 4;
}

// bound for a ring whose work is about this many array rows or memory beats
inline uint64_t budget(uint64_t work) { return 20000 + 40 * work; }

inline std::string ratio(double value) {
  char text[16];
  std::snprintf(text, sizeof text, "%.3f", value);
  return text;
}

// beats per cycle from the first beat to the last, both counted
inline double beat_rate(uint64_t beats, uint64_t first, uint64_t last) {
  return beats ? double(beats) / double(last - first + 1) : 0.0;
}

inline void clear_traffic(Tb& tb) {
  for (auto& traffic : tb.axi.traffic) traffic = IdTraffic{};
  for (auto& traffic : tb.axi.write_traffic) traffic = IdWriteTraffic{};
}

inline uint32_t round_up(uint32_t value, uint32_t unit) { return (value + unit - 1) / unit * unit; }

// rows packed in memory and spad_stride apart in the scratchpad
inline DmaArgs dma_rows(uint64_t mem_addr, uint32_t spad_addr, uint32_t row_bytes, uint32_t rows,
                        uint32_t spad_stride) {
  DmaArgs args;
  args.row_bytes = row_bytes;
  args.count1 = rows;
  args.mem_addr = mem_addr;
  args.mem_stride1 = row_bytes;
  args.spad_addr = spad_addr;
  args.spad_stride1 = spad_stride;
  return args;
}

// bytes from the start of the first row to the end of the last, memory and scratchpad side
inline uint64_t dma_mem_extent(const DmaArgs& args) {
  return uint64_t(args.count2 - 1) * args.mem_stride2 + uint64_t(args.count1 - 1) * args.mem_stride1 +
         args.row_bytes;
}

inline uint64_t dma_spad_extent(const DmaArgs& args) {
  return uint64_t(args.count2 - 1) * args.spad_stride2 + uint64_t(args.count1 - 1) * args.spad_stride1 +
         args.row_bytes;
}

// A, B and C one after another from base, each row padded to whole lines and pad_lines more;
// M and K must be set
inline void place_operands(MatmulArgs& mm, uint64_t base, uint32_t line, uint32_t a_row_bytes,
                           uint32_t b_row_bytes, uint32_t c_row_bytes, uint32_t pad_lines = 0) {
  mm.a_stride = round_up(a_row_bytes, line) + pad_lines * line;
  mm.b_stride = round_up(b_row_bytes, line) + pad_lines * line;
  mm.c_stride = round_up(c_row_bytes, line) + pad_lines * line;
  mm.a_addr = base;
  mm.b_addr = mm.a_addr + uint64_t(mm.m) * mm.a_stride;
  mm.c_addr = mm.b_addr + uint64_t(mm.k) * mm.b_stride;
}

// INT8 matmul of 4 by 4 by 4 with A, B and C at lines 0, 4 and 8
inline MatmulArgs small_matmul(uint32_t line) {
  MatmulArgs mm;
  mm.m = 4;
  mm.n = 4;
  mm.k = 4;
  place_operands(mm, 0, line, 4, 4, 16);
  return mm;
}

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
