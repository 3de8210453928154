#include <cstdio>

#include "jm_test_util.h"

namespace jm {

// Waits on a zero semaphore retire as fast as fetch, decode and the record writer allow. The
// memory answers after one cycle without backpressure, so the figure is the command
// processor's own.
JM_TEST(cmd_rate_waits) {
  const uint32_t kCommands = 255;
  tb.axi.cfg.min_latency = 1;
  tb.axi.cfg.max_latency = 1;
  tb.axi.cfg.arready_rate = 1.0;
  tb.axi.cfg.awready_rate = 1.0;
  tb.axi.cfg.wready_rate = 1.0;
  tb.axi.cfg.rvalid_rate = 1.0;
  tb.axi.cfg.bvalid_rate = 1.0;
  start_engine(tb, 8);

  std::vector<Cmd> cmds;
  for (uint32_t i = 0; i < kCommands; i++) cmds.push_back(cmd_wait(uint16_t(i), 0, 0));
  tb.submit(cmds);
  uint64_t start = tb.cycle;
  while (tb.read_reg(reg::kRingHead) != kCommands) {
    if (tb.cycle - start > budget(kCommands)) tb.fatal("the waits did not retire");
  }
  uint64_t cycles = tb.cycle - start;

  char text[96];
  std::snprintf(text, sizeof text, "%u waits in %llu cycles, %.2f cycles per command", kCommands,
                static_cast<unsigned long long>(cycles), double(cycles) / kCommands);
  tb.note(text);
  tb.wait_idle(budget(kCommands));
  tb.compare_with_model();
}

}  // namespace jm
