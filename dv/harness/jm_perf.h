#pragma once

#include <array>
#include <cstdint>

namespace jm {

// cause of every busy cycle, in the order of the codes of dv/perf/jm_perf_mon.sv
enum IdleCause {
  kIdleActive,
  kIdleARow,
  kIdleWeightTile,
  kIdleWeightLoad,
  kIdleLaunch,
  kIdleAccHalf,
  kIdleCStore,
  kIdleStagingCredit,
  kIdleGroupLanded,
  kIdleRequestQueue,
  kIdlePassHandoff,
  kIdleStart,
  kIdleTail,
  kIdleCauses
};

using IdleCounts = std::array<uint64_t, kIdleCauses>;

const char* idle_cause_name(int cause);
// cycles counted by the bound monitor since the start of the run
IdleCounts idle_counts();

}  // namespace jm
