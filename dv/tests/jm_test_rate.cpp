#include <algorithm>
#include <cstdio>

#include "jm_model_cvt.h"
#include "jm_model_fp.h"
#include "jm_test_mm.h"
#include "jm_test_pp.h"

namespace jm {

// A load and an independent matmul in the scratchpad, alone and then together in both orders.
// Together they must take at most the longer one alone plus a quarter of the shorter one.
JM_TEST(conc_load_matmul_overlap) {
  start_engine(tb);
  steady_memory(tb, 100);
  MmSpace space(tb);
  uint32_t r = tb.cfg.rows;
  uint32_t c = tb.cfg.cols;
  uint32_t bus = tb.cfg.bus_bytes;
  MmPlan plan = space.plan(mm_shape(0, kFmtInt8, kFmtInt8, 512, 2 * c, 8 * r));
  mm_run(tb, plan.loads, plan.work);

  // the load gets the scratchpad above C, sized to take about as long as the matmul
  uint64_t matmul_alone = busy_cycles(tb, {plan.matmul}, plan.work);
  uint32_t load_addr = space.spad_next;
  uint32_t room = tb.cfg.spad_bytes - load_addr;
  uint32_t load_bytes = uint32_t(std::min<uint64_t>(room, matmul_alone * bus)) / 1024 * 1024;
  auto fresh_load = [&]() {
    uint64_t source = space.mem_take(load_bytes);
    tb.mem_random(source, load_bytes);
    return cmd_load_row(space.tag++, source, load_addr, load_bytes);
  };
  auto check_results = [&]() {
    mm_run(tb,
           {cmd_store_row(space.tag++, space.dest_take(plan.c_bytes), uint32_t(plan.args.c_addr),
                          uint32_t(plan.c_bytes)),
            cmd_store_row(space.tag++, space.dest_take(load_bytes), load_addr, load_bytes)},
           plan.c_bytes / bus + load_bytes / bus);
  };
  uint64_t load_work = load_bytes / bus + 1000;
  uint64_t load_alone = busy_cycles(tb, {fresh_load()}, load_work);
  uint64_t matmul_first = busy_cycles(tb, {cmd_matmul(space.tag++, plan.args), fresh_load()},
                                      plan.work + load_work);
  check_results();
  uint64_t load_first = busy_cycles(tb, {fresh_load(), cmd_matmul(space.tag++, plan.args)},
                                    plan.work + load_work);
  check_results();

  uint64_t longer = std::max(matmul_alone, load_alone);
  uint64_t shorter = std::min(matmul_alone, load_alone);
  uint64_t bound = longer + shorter / 4;
  tb.note("RATE matmul alone " + std::to_string(matmul_alone) + ", load of " +
          std::to_string(load_bytes) + " bytes alone " + std::to_string(load_alone) +
          ", matmul then load " + std::to_string(matmul_first) + ", load then matmul " +
          std::to_string(load_first) + ", bound " + std::to_string(bound) + " (sum " +
          std::to_string(matmul_alone + load_alone) + ")");
  tb.check(matmul_first <= bound, "matmul then load took " + std::to_string(matmul_first) +
                                      " busy cycles, bound " + std::to_string(bound));
  tb.check(load_first <= bound, "load then matmul took " + std::to_string(load_first) +
                                    " busy cycles, bound " + std::to_string(bound));
}

// 48 loads of 256 beats each, back to back, at 0 and 200 cycles of read latency. DMA read beats
// over the cycles from the first DMA AR to the last DMA read beat must be at least 0.95.
JM_TEST(dma_load_stream_rate) {
  start_engine(tb, 7);
  uint32_t bus = tb.cfg.bus_bytes;
  uint32_t loads = 48;
  uint32_t load_bytes = 256 * bus;
  uint64_t source = kSourceBase;
  uint64_t dest = kDestBase;
  for (uint32_t latency : {0u, 200u}) {
    steady_memory(tb, latency);
    std::vector<Cmd> ring;
    for (uint32_t i = 0; i < loads; i++) {
      tb.mem_random(source, load_bytes);
      ring.push_back(cmd_load_row(uint16_t(0x100 + i), source, i * load_bytes, load_bytes));
      source += load_bytes + 4096;
    }
    for (auto& traffic : tb.axi.traffic) traffic = IdTraffic{};
    tb.submit(ring);
    tb.wait_idle(budget(uint64_t(loads) * 256) + 10 * latency * loads);

    const IdTraffic& dma = tb.axi.traffic[kIdDmaRead];
    uint64_t window = dma.last_r - dma.first_ar + 1;
    double rate = double(dma.beats) / double(window);
    tb.note("RATE latency " + std::to_string(latency) + ": " + std::to_string(dma.beats) +
            " DMA read beats in " + std::to_string(window) + " cycles, " + ratio(rate) + " per cycle, " +
            std::to_string(tb.axi.traffic[kIdFetch].beats) + " fetch beats");
    tb.check(dma.beats == uint64_t(loads) * 256, "DMA read beats " + std::to_string(dma.beats) +
                                                      ", expected " + std::to_string(loads * 256));
    tb.check(rate >= 0.95, "DMA read rate " + ratio(rate) + " at latency " +
                               std::to_string(latency) + ", bound 0.95");

    // read the stream back through one store
    tb.submit({cmd_store_row(0x200, dest, 0, loads * load_bytes)});
    dest += uint64_t(loads) * load_bytes + 4096;
    tb.wait_idle(budget(uint64_t(loads) * 256) + 10 * latency);
    tb.compare_with_model();
  }
}

namespace {

constexpr uint32_t kStreamBytes = 64 * 1024;
constexpr uint32_t kStreamCommands = 8;

// steady-state bound of the DMA for 1 KiB bursts, N outstanding and latency L
double dma_bound(const Tb& tb, uint32_t outstanding, uint32_t latency) {
  double burst_beats = 1024.0 / tb.cfg.bus_bytes;
  return std::min(1.0, outstanding * burst_beats / (latency + 8.0));
}

// 64 KiB loads of fresh data into regions that repeat after the scratchpad runs out
std::vector<Cmd> stream_loads(MmSpace& space, uint32_t base, uint32_t regions, uint32_t count) {
  std::vector<Cmd> ring;
  for (uint32_t i = 0; i < count; i++) {
    uint64_t source = space.mem_take(kStreamBytes);
    space.tb.mem_random(source, kStreamBytes);
    ring.push_back(cmd_load_row(space.tag++, source, base + (i % regions) * kStreamBytes, kStreamBytes));
  }
  return ring;
}

std::vector<Cmd> store_regions(MmSpace& space, uint32_t base, uint32_t regions) {
  std::vector<Cmd> ring;
  for (uint32_t i = 0; i < regions; i++)
    ring.push_back(cmd_store_row(space.tag++, space.dest_take(kStreamBytes), base + i * kStreamBytes,
                                 kStreamBytes));
  return ring;
}

void check_rate(Tb& tb, const std::string& what, double rate, double bound) {
  tb.check(rate >= 0.95 * bound, what + " " + ratio(rate) + " beats per cycle, pass figure " +
                                     ratio(0.95 * bound) + " (0.95 of the bound " + ratio(bound) + ")");
}

}  // namespace

// Eight loads of 64 KiB back to back at 0 and 200 cycles of read latency. DMA read beats over
// the cycles from the first read beat to the last must reach 0.95 of the DMA bound.
JM_TEST(dma_load_stream_64k) {
  start_engine(tb);
  MmSpace space(tb);
  uint32_t bus = tb.cfg.bus_bytes;
  uint32_t regions = std::min(kStreamCommands, tb.cfg.spad_bytes / kStreamBytes);
  uint64_t beats = uint64_t(kStreamCommands) * kStreamBytes / bus;
  for (uint32_t latency : {0u, 200u}) {
    steady_memory(tb, latency);
    clear_traffic(tb);
    tb.submit(stream_loads(space, 0, regions, kStreamCommands));
    tb.wait_idle(budget(beats) + 10 * latency * kStreamCommands);

    const IdTraffic& dma = tb.axi.traffic[kIdDmaRead];
    double rate = beat_rate(dma.beats, dma.first_r, dma.last_r);
    double bound = dma_bound(tb, 64, latency);
    tb.note("RATE load stream latency " + std::to_string(latency) + ": " + std::to_string(dma.beats) +
            " read beats in " + std::to_string(dma.last_r - dma.first_r + 1) + " cycles, " +
            ratio(rate) + " per cycle (" + ratio(beat_rate(dma.beats, dma.first_ar, dma.last_r)) +
            " from the first AR), bound " + ratio(bound));
    tb.check(dma.beats == beats, "DMA read beats " + std::to_string(dma.beats) + ", expected " +
                                     std::to_string(beats));
    check_rate(tb, "load stream at latency " + std::to_string(latency), rate, bound);

    mm_run(tb, store_regions(space, 0, regions), uint64_t(regions) * kStreamBytes / bus);
  }
}

// Eight stores of 64 KiB back to back at 0 and 200 cycles of write response latency. W beats of
// the DMA over the cycles from the first to the last must reach 0.95 of the DMA bound.
JM_TEST(dma_store_stream_64k) {
  start_engine(tb);
  MmSpace space(tb);
  uint32_t bus = tb.cfg.bus_bytes;
  uint32_t regions = std::min(kStreamCommands, tb.cfg.spad_bytes / kStreamBytes);
  uint64_t beats = uint64_t(kStreamCommands) * kStreamBytes / bus;
  steady_memory(tb, 0);
  mm_run(tb, stream_loads(space, 0, regions, regions), uint64_t(regions) * kStreamBytes / bus);

  for (uint32_t latency : {0u, 200u}) {
    steady_memory(tb, latency);
    std::vector<Cmd> ring;
    for (uint32_t i = 0; i < kStreamCommands; i++)
      ring.push_back(cmd_store_row(space.tag++, space.dest_take(kStreamBytes),
                                   (i % regions) * kStreamBytes, kStreamBytes));
    clear_traffic(tb);
    mm_run(tb, ring, beats + 10 * latency * kStreamCommands);

    const IdWriteTraffic& dma = tb.axi.write_traffic[kIdDmaWrite];
    double rate = beat_rate(dma.beats, dma.first_w, dma.last_w);
    double bound = dma_bound(tb, 32, latency);
    tb.note("RATE store stream latency " + std::to_string(latency) + ": " +
            std::to_string(dma.beats) + " write beats in " +
            std::to_string(dma.last_w - dma.first_w + 1) + " cycles, " + ratio(rate) +
            " per cycle (" + ratio(beat_rate(dma.beats, dma.first_aw, dma.last_w)) +
            " from the first AW), bound " + ratio(bound));
    tb.check(dma.beats == beats, "DMA write beats " + std::to_string(dma.beats) + ", expected " +
                                     std::to_string(beats));
    check_rate(tb, "store stream at latency " + std::to_string(latency), rate, bound);
  }
}

// A stream of 64 KiB loads beside an independent matmul in the scratchpad, sized to take about as
// long, at 0 and 200 cycles of read latency. Together they must finish within the longer one
// alone divided by 0.95.
JM_TEST(dma_load_beside_matmul) {
  start_engine(tb);
  MmSpace space(tb);
  uint32_t r = tb.cfg.rows;
  uint32_t c = tb.cfg.cols;
  uint32_t bus = tb.cfg.bus_bytes;
  MmShape shape = mm_shape(0, kFmtInt8, kFmtInt8, 512, 4 * c, 8 * r);
  shape.output = kOutInt8;
  steady_memory(tb, 0);
  MmPlan plan = space.plan(shape);
  mm_run(tb, plan.loads, plan.work);

  uint32_t base = round_up(space.spad_next, 1024);
  uint32_t regions = (tb.cfg.spad_bytes - base) / kStreamBytes;
  if (regions < 2) tb.fatal("fewer than two 64 KiB regions beside the matmul");
  uint64_t load_beats = kStreamBytes / bus;
  auto check_results = [&]() {
    mm_run(tb, plan.stores + store_regions(space, base, regions),
           plan.c_bytes / bus + regions * load_beats);
  };

  for (uint32_t latency : {0u, 200u}) {
    steady_memory(tb, latency);
    uint64_t matmul_alone = busy_cycles(tb, {cmd_matmul(space.tag++, plan.args)}, plan.work);
    uint32_t count = std::max<uint32_t>(2, uint32_t((matmul_alone + load_beats / 2) / load_beats));
    uint64_t stream_work = count * load_beats + 10 * latency * count;
    uint64_t loads_alone = busy_cycles(tb, stream_loads(space, base, regions, count), stream_work);

    std::vector<Cmd> ring = {cmd_matmul(space.tag++, plan.args)};
    ring = ring + stream_loads(space, base, regions, count);
    clear_traffic(tb);
    uint64_t together = busy_cycles(tb, ring, plan.work + stream_work);
    const IdTraffic& dma = tb.axi.traffic[kIdDmaRead];
    check_results();

    uint64_t longer = std::max(matmul_alone, loads_alone);
    uint64_t sum = matmul_alone + loads_alone;
    tb.note("RATE latency " + std::to_string(latency) + ": matmul alone " +
            std::to_string(matmul_alone) + ", " + std::to_string(count) + " loads of 64 KiB alone " +
            std::to_string(loads_alone) + ", together " + std::to_string(together) +
            " busy cycles, " + ratio(double(together) / double(sum)) + " of the sum and " +
            ratio(double(longer) / double(together)) + " of the longer one's rate, load beats " +
            ratio(beat_rate(dma.beats, dma.first_r, dma.last_r)) + " per cycle beside the matmul");
    tb.check(double(longer) >= 0.95 * double(together),
             "load stream beside the matmul at latency " + std::to_string(latency) + " took " +
                 std::to_string(together) + " busy cycles, pass figure " +
                 std::to_string(uint64_t(double(longer) / 0.95)) + " (the longer one alone over 0.95)");
  }
}

namespace {

constexpr uint32_t kRateRows = 128;

// random FP32 values of magnitude 2^-7 to 2^8
uint32_t moderate_fp32(Tb& tb) {
  return tb.random(0, 1) << 31 | tb.random(120, 135) << 23 | tb.random(0, 0x7FFFFF);
}

// channel scales near 2^-16 and biases of 1/8 to 1/2, the bias at the next line after the scales
uint32_t place_vectors(MmSpace& space, uint32_t count, std::vector<Cmd>* loads) {
  Tb& tb = space.tb;
  uint32_t vector_bytes = round_up(4 * count, tb.cfg.line_bytes);
  uint32_t addr = space.spad_take(2 * vector_bytes);
  std::vector<uint32_t> values(2 * vector_bytes / 4);
  for (uint32_t i = 0; i < count; i++) {
    values[i] = 0x37800000u + tb.random(0, 0x7FFFFF);
    values[vector_bytes / 4 + i] = tb.random(0, 1) << 31 | (0x3E000000u + tb.random(0, 0xFFFFFF));
  }
  std::vector<uint8_t> data = words(values);
  uint64_t source = space.mem_take(data.size());
  tb.mem_write(source, data.data(), data.size());
  loads->push_back(cmd_load_row(space.tag++, source, addr, uint32_t(data.size())));
  return addr;
}

struct DrainCase {
  uint8_t output;
  uint8_t function;
  const char* name;
};

}  // namespace

// The drain of every output format. A matmul of one pass per tile and tiles of 128 rows is bound
// by its drain, so the busy cycles of four N tiles less those of two are the drain of two tiles,
// 2 x 128 x ceil(C/L) beats at one beat per cycle.
JM_TEST(mm_drain_rate) {
  start_engine(tb);
  steady_memory(tb, 0);
  MmSpace space(tb);
  uint32_t r = tb.cfg.rows;
  uint32_t c = tb.cfg.cols;
  uint32_t lanes = tb.cfg.lanes;
  MmPlan base = space.plan(mm_shape(0, kFmtInt8, kFmtInt8, kRateRows, 4 * c, r));
  std::vector<Cmd> setup = base.loads;
  uint32_t vectors = place_vectors(space, 4 * c, &setup);
  uint32_t c_bytes = uint32_t(base.c_bytes);
  uint32_t c_regions[2] = {uint32_t(base.args.c_addr), space.spad_take(c_bytes)};
  mm_run(tb, setup, base.work);

  const uint8_t scale_bias = kOutputScale | kOutputBias;
  const DrainCase cases[] = {
      {kOutInt32, 0, "INT32"},
      {kOutFp32, 0, "FP32"},
      {kOutBf16, 0, "BF16"},
      {kOutE4m3, 0, "E4M3"},
      {kOutE5m2, 0, "E5M2"},
      {kOutInt8, 0, "INT8"},
      {uint8_t(kOutFp32 | scale_bias), 0, "FP32 scale bias"},
      {uint8_t(kOutBf16 | scale_bias), 0, "BF16 scale bias"},
      {uint8_t(kOutE4m3 | scale_bias), 0, "E4M3 scale bias"},
      {uint8_t(kOutE5m2 | kOutputScale), 0, "E5M2 scale"},
      {uint8_t(kOutInt8 | kOutputBias), 0, "INT8 bias"},
      {uint8_t(kOutFp32 | scale_bias), 2, "FP32 scale bias tanh"},
      {uint8_t(kOutBf16 | kOutputScale), 3, "BF16 scale sigmoid"},
      {uint8_t(kOutE4m3 | scale_bias | kOutputOvfNan), 4, "E4M3 scale bias gelu"},
      {uint8_t(kOutInt8 | scale_bias), 5, "INT8 scale bias silu"},
  };
  uint64_t tile_beats = uint64_t(kRateRows) * ((c + lanes - 1) / lanes);
  for (const DrainCase& drain : cases) {
    uint64_t cycles[2];
    for (int wide = 0; wide < 2; wide++) {
      MatmulArgs args = base.args;
      args.output = drain.output;
      args.function = drain.function;
      // without chan_scale the bias sits at vec_addr itself
      bool bias_only = (drain.output & scale_bias) == kOutputBias;
      args.vec_addr = bias_only ? vectors + round_up(16 * c, tb.cfg.line_bytes) : vectors;
      args.n = (2 + 2 * wide) * c;
      args.c_addr = c_regions[wide];
      cycles[wide] = busy_cycles(tb, {cmd_matmul(space.tag++, args)}, base.work);
    }
    mm_run(tb,
           {cmd_store_row(space.tag++, space.dest_take(c_bytes), c_regions[0], c_bytes),
            cmd_store_row(space.tag++, space.dest_take(c_bytes), c_regions[1], c_bytes)},
           2 * c_bytes / tb.cfg.bus_bytes);

    uint64_t beats = 2 * tile_beats;
    double rate = cycles[1] > cycles[0] ? double(beats) / double(cycles[1] - cycles[0]) : 0.0;
    tb.note(std::string("RATE drain ") + drain.name + ": " + std::to_string(cycles[0]) + " and " +
            std::to_string(cycles[1]) + " busy cycles for two and four N tiles, " + ratio(rate) +
            " beats and " + ratio(rate * lanes / c) + " C rows per cycle");
    tb.check(rate >= 0.95, std::string("drain of ") + drain.name + " at " + ratio(rate) +
                               " beats per cycle, pass figure 0.950");
  }
}

// Source beats of L values per cycle of an FP32 post-process of eight beats per row, with and
// without channel scale and bias. The busy cycles of 256 rows less those of 64 rows are 192 x 8
// beats at one beat per cycle.
JM_TEST(pp_rate_scale_bias) {
  start_engine(tb);
  steady_memory(tb, 0);
  MmSpace space(tb);
  uint32_t lanes = tb.cfg.lanes;
  uint32_t cols = 8 * lanes;
  uint32_t stride = 4 * cols;
  const uint32_t row_counts[2] = {64, 256};

  std::vector<Cmd> setup;
  uint32_t vectors = place_vectors(space, cols, &setup);
  std::vector<uint32_t> values(row_counts[1] * cols);
  for (auto& value : values) value = moderate_fp32(tb);
  std::vector<uint8_t> data = words(values);
  uint64_t source = space.mem_take(data.size());
  tb.mem_write(source, data.data(), data.size());
  uint32_t src = space.spad_take(uint32_t(data.size()));
  setup.push_back(cmd_load_row(space.tag++, source, src, uint32_t(data.size())));
  uint32_t dst_bytes[2] = {row_counts[0] * stride, row_counts[1] * stride};
  uint32_t dst[2] = {space.spad_take(dst_bytes[0]), space.spad_take(dst_bytes[1])};
  mm_run(tb, setup, data.size() / tb.cfg.bus_bytes);

  const std::pair<uint8_t, const char*> cases[] = {
      {0, "plain"}, {kPostScale, "scale"}, {kPostBias, "bias"}, {kPostScale | kPostBias, "scale and bias"}};
  for (const auto& [flags, name] : cases) {
    uint64_t cycles[2];
    for (int size = 0; size < 2; size++) {
      PostArgs post;
      post.flags = flags;
      post.rows = row_counts[size];
      post.cols = cols;
      post.src = src;
      post.dst = dst[size];
      post.src_stride = stride;
      post.dst_stride = stride;
      bool bias_only = flags == kPostBias;
      post.vec = bias_only ? vectors + round_up(4 * cols, tb.cfg.line_bytes) : vectors;
      cycles[size] = busy_cycles(tb, {cmd_post_full(space.tag++, post)}, post.rows * 8);
    }
    mm_run(tb,
           {cmd_store_row(space.tag++, space.dest_take(dst_bytes[0]), dst[0], dst_bytes[0]),
            cmd_store_row(space.tag++, space.dest_take(dst_bytes[1]), dst[1], dst_bytes[1])},
           (dst_bytes[0] + dst_bytes[1]) / tb.cfg.bus_bytes);

    uint64_t beats = uint64_t(row_counts[1] - row_counts[0]) * (cols / lanes);
    double rate = cycles[1] > cycles[0] ? double(beats) / double(cycles[1] - cycles[0]) : 0.0;
    tb.note(std::string("RATE post-process ") + name + ": " + std::to_string(cycles[0]) + " and " +
            std::to_string(cycles[1]) + " busy cycles for 64 and 256 rows, " + ratio(rate) +
            " source beats per cycle");
    tb.check(rate >= 0.95, std::string("post-process ") + name + " at " + ratio(rate) +
                               " source beats per cycle, pass figure 0.950");
  }
}

// A load and then a store of 1,024 rows of one scratchpad line each, at 400 cycles of latency
// without backpressure. Every row is a burst of its own, so the master must reach its limits of
// 64 reads and 32 writes outstanding and never pass them.
JM_TEST(axi_outstanding_peak) {
  start_engine(tb);
  steady_memory(tb, 400);
  MmSpace space(tb);
  uint32_t line = tb.cfg.line_bytes;
  uint32_t rows = 1024;
  uint64_t work = uint64_t(rows) * line / tb.cfg.bus_bytes + rows;

  uint64_t source = space.mem_take(2ull * rows * line);
  DmaArgs load = dma_rows(source, space.spad_take(rows * line), line, rows, line);
  load.mem_stride1 = 2 * line;
  tb.mem_random(load.mem_addr, 2ull * rows * line);
  tb.axi.clear_peaks();
  mm_run(tb, {cmd_load(space.tag++, load)}, work);
  uint32_t peak_reads = tb.axi.peak_reads;

  DmaArgs store = load;
  store.mem_addr = space.dest_take(2ull * rows * line);
  tb.axi.clear_peaks();
  mm_run(tb, {cmd_store(space.tag++, store)}, work);
  uint32_t peak_writes = tb.axi.peak_writes;

  tb.note("RATE outstanding peaks: " + std::to_string(peak_reads) + " reads during the load, " +
          std::to_string(peak_writes) + " writes during the store");
  tb.check(peak_reads == 64,
           "peak of " + std::to_string(peak_reads) + " reads outstanding, expected 64");
  tb.check(peak_writes == 32,
           "peak of " + std::to_string(peak_writes) + " writes outstanding, expected 32");
}

}  // namespace jm
