#pragma once

#include <string>

#include "jm_test_util.h"

namespace jm {

// error responses to bursts of a load or store, which must then not be DONE
inline uint32_t dma_error_responses(Tb& tb, uint32_t slot) {
  uint8_t bytes[64];
  tb.model.mem.read(tb.model.ring_base() + 64ull * slot, bytes, 64);
  if (bytes[0] != kOpLoad && bytes[0] != kOpStore) return 0;
  auto get = [&](int offset, int size) {
    uint64_t value = 0;
    for (int i = 0; i < size; i++) value |= uint64_t(bytes[offset + i]) << (8 * i);
    return value;
  };
  uint64_t low = get(8, 8) / tb.cfg.bus_bytes * tb.cfg.bus_bytes;
  uint64_t high = get(8, 8) + (get(22, 2) - 1) * get(28, 4) + (get(20, 2) - 1) * get(24, 4) + get(4, 4);
  uint8_t id = bytes[0] == kOpLoad ? kIdDmaRead : kIdDmaWrite;
  uint32_t count = 0;
  for (const ErrorEvent& event : tb.axi.error_events)
    count += event.id == id && event.burst_addr >= low && event.burst_addr < high;
  return count;
}

// Steer the model through the records the design wrote, where timing decides the outcome. A
// FAILED record is taken only where errors are injected at random.
inline void follow_records(Tb& tb, uint32_t first, uint32_t count, bool failures_allowed) {
  auto records = tb.dut_records(first, count);
  for (uint32_t i = 0; i < count; i++) {
    const Record& record = records[i];
    uint32_t slot = (first + i) % tb.slots;
    if (tb.model.head() != slot) break;
    tb.check(record.slot == slot, "record at slot " + std::to_string(slot) + " names slot " +
                                      std::to_string(record.slot));
    if (record.status == kDone) {
      uint32_t errors = dma_error_responses(tb, slot);
      tb.check(errors == 0, "slot " + std::to_string(slot) + " is DONE after " + std::to_string(errors) +
                                " error responses to its bursts");
      tb.model.set_retire_limit(1);
      tb.model.run();
      tb.model.set_retire_limit(-1);
    } else if (record.status == kFailed && failures_allowed) {
      tb.check(record.cause >= kCauseReadSlverr && record.cause <= kCauseWriteDecerr,
               "slot " + std::to_string(slot) + " FAILED with cause " + cause_name(record.cause) +
                   " where only error responses were injected");
      tb.model.fail_head(record.cause);
      break;
    } else if (record.status == kAborted) {
      tb.model.abort();
      break;
    } else {
      tb.check(false, "record at slot " + std::to_string(slot) + " is " +
                          status_name(record.status) + " where the model does not expect it");
      break;
    }
  }
}

inline void clear_error(Tb& tb) {
  tb.write_reg(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlClearError);
  tb.write_reg(reg::kIntStatus, 0x3FF);
}

}  // namespace jm
