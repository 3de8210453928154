#include <cstdio>

#include "jm_test_util.h"

namespace jm {

// Waits on a zero semaphore retire as fast as fetch, decode and the record writer allow. The
// memory takes every request and answers in the next cycle, so the figure is the command
// processor's own. The rate is taken between the first and the last record W beat, which
// leaves out the fetch of the first commands and the last record's round trip.
JM_TEST(cmd_rate_waits) {
  const uint32_t kCommands = 255;
  tb.axi.cfg.min_latency = 0;
  tb.axi.cfg.max_latency = 0;
  tb.axi.cfg.arready_rate = 1.0;
  tb.axi.cfg.awready_rate = 1.0;
  tb.axi.cfg.wready_rate = 1.0;
  tb.axi.cfg.rvalid_rate = 1.0;
  tb.axi.cfg.bvalid_rate = 1.0;
  start_engine(tb, 8);

  std::vector<Cmd> cmds;
  for (uint32_t i = 0; i < kCommands; i++) cmds.push_back(cmd_wait(uint16_t(i), 0, 0));
  for (auto& traffic : tb.axi.write_traffic) traffic = IdWriteTraffic{};
  tb.submit(cmds);
  uint64_t start = tb.cycle;
  while (tb.read_reg(reg::kRingHead) != kCommands) {
    if (tb.cycle - start > budget(kCommands)) tb.fatal("the waits did not retire");
  }
  uint64_t cycles = tb.cycle - start;

  const IdWriteTraffic& records = tb.axi.write_traffic[kIdRecord];
  double per_command = records.beats > 1
      ? double(records.last_w - records.first_w) / double(records.beats - 1)
      : 0.0;
  double allowed = tb.cfg.build == 0 ? 1.0 : 4.0;
  char text[160];
  std::snprintf(text, sizeof text,
                "%u waits in %llu cycles, %.2f cycles per command from the first to the last "
                "record",
                kCommands, static_cast<unsigned long long>(cycles), per_command);
  tb.note(text);
  tb.check(records.beats == kCommands,
           "record writes " + std::to_string(records.beats) + ", expected " +
               std::to_string(kCommands));
  std::snprintf(text, sizeof text, "%.2f cycles per command, above the %.0f of the specification",
                per_command, allowed);
  tb.check(per_command <= allowed, text);
  tb.wait_idle(budget(kCommands));
  tb.compare_with_model();
}

}  // namespace jm
