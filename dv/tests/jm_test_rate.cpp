#include <algorithm>
#include <cstdio>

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

}  // namespace jm
