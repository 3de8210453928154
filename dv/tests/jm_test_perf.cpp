#include <cstdio>

#include "jm_test_pp.h"

namespace jm {

namespace {

// one line per target for make perf: PERF <build> <name> <MET|MISS|NOT_MEASURED> <figure> <reason>
void report(Tb& tb, const std::string& name, const std::string& state, const std::string& figure,
            const std::string& reason) {
  std::printf("PERF %s %s %s %s %s\n", tb.cfg.build == 0 ? "large" : "small", name.c_str(),
              state.c_str(), figure.c_str(), reason.c_str());
  std::fflush(stdout);
}

struct PerfShape {
  uint32_t m;
  uint32_t n;
  uint32_t k;
  uint8_t out_fmt;
};

std::string shape_name(const PerfShape& s) {
  return std::to_string(s.m) + "x" + std::to_string(s.n) + "x" + std::to_string(s.k) + " INT8 to " +
         (s.out_fmt == kOutInt8 ? "INT8" : "INT32");
}

uint64_t operand_bytes(const Tb& tb, const PerfShape& s) {
  uint32_t line = tb.cfg.line_bytes;
  return uint64_t(s.m) * round_up(s.k, line) + uint64_t(s.k) * round_up(s.n, line) +
         uint64_t(s.m) * round_up(s.n * out_bytes(s.out_fmt), line);
}

// loads A and B, then times the matmul alone; returns ACTIVE / CYCLES or a negative value
double measure(Flow& flow, const PerfShape& s) {
  Tb& tb = flow.tb;
  uint32_t line = tb.cfg.line_bytes;
  MatmulArgs mm;
  mm.m = s.m;
  mm.n = s.n;
  mm.k = s.k;
  mm.output = s.out_fmt;
  mm.a_stride = round_up(s.k, line);
  mm.b_stride = round_up(s.n, line);
  mm.c_stride = round_up(s.n * out_bytes(s.out_fmt), line);
  mm.a_addr = 0;
  mm.b_addr = uint64_t(s.m) * mm.a_stride;
  mm.c_addr = mm.b_addr + uint64_t(s.k) * mm.b_stride;
  std::vector<uint8_t> a(size_t(s.m) * s.k);
  std::vector<uint8_t> b(size_t(s.k) * s.n);
  for (auto& byte : a) byte = uint8_t(tb.rng());
  for (auto& byte : b) byte = uint8_t(tb.rng());
  flow.load(0, a, s.k, mm.a_stride);
  flow.load(uint32_t(mm.b_addr), b, s.n, mm.b_stride);
  if (!flow.run()) return -1;

  uint64_t cycles_before = tb.read_counter(reg::kCyclesLo);
  uint64_t active_before = tb.read_counter(reg::kActiveLo);
  uint64_t model_active_before = tb.model.active_rows;
  uint64_t passes = (s.k + tb.cfg.rows - 1) / tb.cfg.rows;
  uint64_t n_tiles = (s.n + tb.cfg.cols - 1) / tb.cfg.cols;
  flow.add(cmd_matmul(flow.tag(), mm), 2 * uint64_t(s.m) * passes * n_tiles);
  bool done = flow.run();
  uint64_t cycles = tb.read_counter(reg::kCyclesLo) - cycles_before;
  uint64_t active = tb.read_counter(reg::kActiveLo) - active_before;
  uint64_t want_active = tb.model.active_rows - model_active_before;
  tb.check(active == want_active, "ACTIVE grew by " + std::to_string(active) + ", expected " +
                                      std::to_string(want_active));
  tb.note(shape_name(s) + ": ACTIVE " + std::to_string(active) + ", CYCLES " + std::to_string(cycles));
  if (!done || cycles == 0) return -1;
  return double(active) / double(cycles);
}

std::string percent(double value) {
  char text[32];
  std::snprintf(text, sizeof text, "%.1f%%", 100.0 * value);
  return text;
}

}  // namespace

JM_TEST(perf_gemm_512) {
  const double target = 0.90;
  Flow flow(tb);
  PerfShape full = {512, 512, 512, kOutInt8};
  bool fits = operand_bytes(tb, full) <= tb.cfg.spad_bytes;
  std::string not_built = "the sequencer's memory operands (a_mem, b_mem) are not built";
  if (!fits)
    report(tb, "gemm_512_streamed", "NOT_MEASURED", "-",
           "streaming the operands from memory without added latency needs them, " + not_built);
  report(tb, "gemm_512_memory", "NOT_MEASURED", "-/80%",
         "operands from memory at 200-cycle latency, " + not_built);

  auto measure_and_report = [&](const PerfShape& shape, const std::string& name,
                                const std::string& label) {
    double utilization = -1;
    try {
      utilization = measure(flow, shape);
    } catch (const TestFailure& failure) {
      report(tb, name, "NOT_MEASURED", "-", shape_name(shape) + " failed: " + failure.what());
      throw;
    }
    if (utilization < 0)
      report(tb, name, "NOT_MEASURED", "-", shape_name(shape) + " did not complete");
    else
      report(tb, name, utilization >= target ? "MET" : "MISS", percent(utilization) + "/90%", label);
  };

  // a shape with INT32 C that fits either build, reported under its own name
  PerfShape reduced = tb.cfg.build == 0 ? PerfShape{512, 256, 512, kOutInt32}
                                        : PerfShape{256, 128, 256, kOutInt32};
  measure_and_report(reduced, "gemm_reduced_spad", "reduced shape " + shape_name(reduced) + ", not the target");

  if (!fits) {
    report(tb, "gemm_512_spad", "MISS", "-",
           "A, B and INT8 C of " + shape_name(full) + " take " +
               std::to_string(operand_bytes(tb, full) / 1024) + " KiB, the scratchpad holds " +
               std::to_string(tb.cfg.spad_bytes / 1024) + " KiB (DR-12)");
    return;
  }
  measure_and_report(full, "gemm_512_spad", shape_name(full) + " with A, B and C in the scratchpad");
}

}  // namespace jm
