#pragma once

#include <cstdint>

namespace jm {

enum class SfuFn : uint32_t {
    kNone = 0,
    kExp = 1,
    kTanh = 2,
    kSigmoid = 3,
    kGelu = 4,
    kSilu = 5,
    kRecip = 6,
    kRsqrt = 7,
};

// bit-exact result of one jm_sfu lane
uint32_t sfu_eval(SfuFn fn, uint32_t arg);

}  // namespace jm
