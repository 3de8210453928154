#pragma once

#include <string>

#include "jm_test_util.h"

namespace jm {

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
      tb.model.set_retire_limit(1);
      tb.model.run();
      tb.model.set_retire_limit(-1);
    } else if (record.status == kFailed && failures_allowed) {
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
