#include <cmath>
#include <cstdint>
#include <cstring>

// binary32 addition on the host, round-to-nearest-even with subnormals
extern "C" uint32_t jm_ref_fp32_add(uint32_t a, uint32_t b) {
  float fa;
  float fb;
  std::memcpy(&fa, &a, sizeof fa);
  std::memcpy(&fb, &b, sizeof fb);
  volatile float sum = fa + fb;
  float result = sum;
  if (std::isnan(result)) {
    return 0x7FC00000u;
  }
  uint32_t bits;
  std::memcpy(&bits, &result, sizeof bits);
  return bits;
}
