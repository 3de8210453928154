#include <algorithm>
#include <cstdio>
#include <map>

#include "jm_model_fp.h"
#include "jm_perf.h"
#include "jm_test_mm.h"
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

std::string percent(double value) {
  char text[32];
  std::snprintf(text, sizeof text, "%.1f%%", 100.0 * value);
  return text;
}

struct Counters {
  uint64_t cycles;
  uint64_t active;
  uint64_t model_active;
  IdleCounts causes;
};

Counters counters(Tb& tb) {
  return {tb.read_counter(reg::kCyclesLo), tb.read_counter(reg::kActiveLo), tb.model.active_rows,
          idle_counts()};
}

std::string thousands(uint64_t value) {
  std::string text = std::to_string(value);
  for (int at = int(text.size()) - 3; at > 0; at -= 3) text.insert(size_t(at), ",");
  return text;
}

std::string lengths_text(const std::map<uint32_t, uint64_t>& lengths) {
  std::string text;
  for (const auto& [beats, count] : lengths)
    text += (text.empty() ? "" : ", ") + thousands(count) + " x " + std::to_string(beats);
  return text.empty() ? "none" : text;
}

// Busy cycles by cause, as classified by the monitor bound into the top level, and the AXI
// bursts of the run. The causes must add up to CYCLES, otherwise the breakdown is not printed
// as a result and the test fails.
void report_breakdown(Tb& tb, const std::string& name, const Counters& before,
                      const Counters& after) {
  const char* build = tb.cfg.build == 0 ? "large" : "small";
  uint64_t cycles = after.cycles - before.cycles;
  uint64_t counted = 0;
  for (int cause = 0; cause < kIdleCauses; cause++)
    counted += after.causes[cause] - before.causes[cause];
  tb.check(counted == cycles, "the idle monitor counted " + std::to_string(counted) +
                                  " busy cycles, CYCLES grew by " + std::to_string(cycles));
  auto line = [&](const std::string& text) {
    std::printf("BREAKDOWN %s %s %s\n", build, name.c_str(), text.c_str());
  };
  line("cycles " + thousands(cycles) + ", counted by cause " + thousands(counted));
  for (int cause = 0; cause < kIdleCauses; cause++) {
    uint64_t value = after.causes[cause] - before.causes[cause];
    char text[96];
    std::snprintf(text, sizeof text, "  %-38s %9s  %5.1f%%", idle_cause_name(cause),
                  thousands(value).c_str(), cycles ? 100.0 * double(value) / double(cycles) : 0.0);
    line(text);
  }
  line("AXI read bursts (count x beats): " + lengths_text(tb.axi.read_lengths));
  line("AXI write bursts (count x beats): " + lengths_text(tb.axi.write_lengths));
  line("peak reads in flight " + std::to_string(tb.axi.peak_reads) + ", peak writes in flight " +
       std::to_string(tb.axi.peak_writes));
  std::fflush(stdout);
}

// ACTIVE / CYCLES between two counter reads, with ACTIVE checked against the model
double utilization(Tb& tb, const PerfShape& s, const Counters& before, const Counters& after) {
  uint64_t cycles = after.cycles - before.cycles;
  uint64_t active = after.active - before.active;
  uint64_t want_active = after.model_active - before.model_active;
  tb.check(active == want_active, "ACTIVE grew by " + std::to_string(active) + ", expected " +
                                      std::to_string(want_active));
  tb.note(shape_name(s) + ": ACTIVE " + std::to_string(active) + ", CYCLES " + std::to_string(cycles));
  if (cycles == 0) return -1;
  return double(active) / double(cycles);
}

// loads A and B, then times the matmul alone; returns ACTIVE / CYCLES or a negative value
double measure_spad(Flow& flow, const PerfShape& s) {
  Tb& tb = flow.tb;
  uint32_t line = tb.cfg.line_bytes;
  MatmulArgs mm;
  mm.m = s.m;
  mm.n = s.n;
  mm.k = s.k;
  mm.output = s.out_fmt;
  place_operands(mm, 0, line, s.k, s.n, s.n * out_bytes(s.out_fmt));
  std::vector<uint8_t> a(size_t(s.m) * s.k);
  std::vector<uint8_t> b(size_t(s.k) * s.n);
  for (auto& byte : a) byte = uint8_t(tb.rng());
  for (auto& byte : b) byte = uint8_t(tb.rng());
  flow.load(0, a, s.k, mm.a_stride);
  flow.load(uint32_t(mm.b_addr), b, s.n, mm.b_stride);
  if (!flow.run()) return -1;

  Counters before = counters(tb);
  uint64_t passes = (s.k + tb.cfg.rows - 1) / tb.cfg.rows;
  uint64_t n_tiles = (s.n + tb.cfg.cols - 1) / tb.cfg.cols;
  flow.add(cmd_matmul(flow.tag(), mm), 2 * uint64_t(s.m) * passes * n_tiles);
  bool done = flow.run();
  double result = utilization(tb, s, before, counters(tb));
  return done ? result : -1;
}

// A, B and C in memory behind a fixed read and write latency, with no other backpressure
double measure_memory(Tb& tb, const PerfShape& s, uint32_t latency, const std::string& name) {
  steady_memory(tb, latency);
  tb.axi.cfg.reorder = false;

  // the whole scratchpad stages operands, less the 1 KiB that the size field cannot express
  uint32_t staging_kib = std::min<uint32_t>(tb.cfg.spad_bytes / 1024, 1023);
  MmSpace space(tb, staging_kib);
  MmShape shape = mm_shape(kMmAMem | kMmBMem | kMmCMem, kFmtInt8, kFmtInt8, s.m, s.n, s.k);
  shape.output = s.out_fmt;
  MmPlan plan = space.plan(shape);

  tb.axi.read_lengths.clear();
  tb.axi.write_lengths.clear();
  tb.axi.peak_reads = 0;
  tb.axi.peak_writes = 0;
  Counters before = counters(tb);
  mm_run(tb, mm_ring(plan), plan.work);
  Counters after = counters(tb);
  report_breakdown(tb, name, before, after);
  return utilization(tb, s, before, after);
}

void measure_and_report(Tb& tb, const std::function<double()>& measure, const PerfShape& shape,
                        const std::string& name, double target, const std::string& label) {
  double result = -1;
  try {
    result = measure();
  } catch (const TestFailure& failure) {
    report(tb, name, "NOT_MEASURED", "-", shape_name(shape) + " failed: " + failure.what());
    throw;
  }
  std::string figure = (result < 0 ? "-" : percent(result)) + "/" + percent(target);
  if (result < 0 || tb.errors())
    report(tb, name, "NOT_MEASURED", figure, shape_name(shape) + " did not complete or mismatched");
  else
    report(tb, name, result >= target ? "MET" : "MISS", figure, label);
}

}  // namespace

JM_TEST(perf_gemm_512) {
  Flow flow(tb);
  PerfShape full = {512, 512, 512, kOutInt8};

  // a shape with INT32 C that fits either build, reported under its own name
  PerfShape reduced = tb.cfg.build == 0 ? PerfShape{512, 256, 512, kOutInt32}
                                        : PerfShape{256, 128, 256, kOutInt32};
  measure_and_report(
      tb, [&] { return measure_spad(flow, reduced); }, reduced, "gemm_reduced_spad", 0.90,
      "reduced shape " + shape_name(reduced) + ", not the target");

  if (operand_bytes(tb, full) > tb.cfg.spad_bytes) {
    report(tb, "gemm_512_spad", "MISS", "-/90.0%",
           "A, B and INT8 C of " + shape_name(full) + " take " +
               std::to_string(operand_bytes(tb, full) / 1024) + " KiB, the scratchpad holds " +
               std::to_string(tb.cfg.spad_bytes / 1024) + " KiB (DR-12)");
    return;
  }
  measure_and_report(
      tb, [&] { return measure_spad(flow, full); }, full, "gemm_512_spad", 0.90,
      shape_name(full) + " with A, B and C in the scratchpad");
}

JM_TEST(perf_gemm_512_memory) {
  start_engine(tb);
  PerfShape full = {512, 512, 512, kOutInt8};
  measure_and_report(
      tb, [&] { return measure_memory(tb, full, 200, "gemm_512_memory"); }, full, "gemm_512_memory", 0.80,
      shape_name(full) + " with A, B and C in memory at 200-cycle latency");
}

// The small build cannot hold the GEMM in its scratchpad, so the same GEMM streamed from memory
// without added latency is printed beside the capacity miss. It is never the in-scratchpad figure.
JM_TEST(perf_gemm_512_streamed) {
  start_engine(tb);
  PerfShape full = {512, 512, 512, kOutInt8};
  measure_and_report(
      tb, [&] { return measure_memory(tb, full, 1, "gemm_512_streamed"); }, full, "gemm_512_streamed", 0.90,
      shape_name(full) + " streamed from memory with no added latency, not the in-scratchpad target");
}

}  // namespace jm
