#include <algorithm>
#include <cstdio>

#include "jm_model_cvt.h"
#include "jm_model_fp.h"
#include "jm_test_mm.h"

namespace jm {

namespace {

std::string ratio(double value) {
  char text[16];
  std::snprintf(text, sizeof text, "%.3f", value);
  return text;
}

void steady_memory(Tb& tb, uint32_t latency) {
  tb.axi.cfg.min_latency = latency;
  tb.axi.cfg.max_latency = latency;
  tb.axi.cfg.arready_rate = 1.0;
  tb.axi.cfg.awready_rate = 1.0;
  tb.axi.cfg.wready_rate = 1.0;
  tb.axi.cfg.rvalid_rate = 1.0;
  tb.axi.cfg.bvalid_rate = 1.0;
}

// busy cycles of one ring, checked against the model
uint64_t busy_cycles(Tb& tb, const std::vector<Cmd>& ring, uint64_t work) {
  uint64_t before = tb.read_counter(reg::kCyclesLo);
  mm_run(tb, ring, work);
  return tb.read_counter(reg::kCyclesLo) - before;
}

}  // namespace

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

double beat_rate(uint64_t beats, uint64_t first, uint64_t last) {
  return beats ? double(beats) / double(last - first + 1) : 0.0;
}

void clear_traffic(Tb& tb) {
  for (auto& traffic : tb.axi.traffic) traffic = IdTraffic{};
  for (auto& traffic : tb.axi.write_traffic) traffic = IdWriteTraffic{};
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

std::vector<Cmd> operator+(std::vector<Cmd> left, const std::vector<Cmd>& right) {
  left.insert(left.end(), right.begin(), right.end());
  return left;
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

}  // namespace jm
