#include "jm_perf.h"

namespace {

jm::IdleCounts counts{};

}  // namespace

// called by jm_perf_mon in every busy cycle of the engine
extern "C" void jm_perf_cycle(int cause) {
  if (cause >= 0 && cause < jm::kIdleCauses) counts[cause]++;
}

namespace jm {

const char* idle_cause_name(int cause) {
  static const char* const names[kIdleCauses] = {
      "row launched",
      "waiting for an A row",
      "waiting for a weight tile",
      "weight load not hidden",
      "launch spacing or scales",
      "accumulator half not free",
      "C buffer or store not free",
      "staging credit",
      "group not landed",
      "sequencer DMA queue full",
      "pass hand-over",
      "command start and plan",
      "drain and store after the last pass",
  };
  return cause >= 0 && cause < kIdleCauses ? names[cause] : "unknown";
}

IdleCounts idle_counts() { return counts; }

}  // namespace jm
