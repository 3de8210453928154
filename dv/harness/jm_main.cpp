#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "jm_tb.h"

#ifndef JM_BUILD
#define JM_BUILD 1
#endif

int main(int argc, char** argv) {
  std::string test;
  uint64_t seed = 1;
  jm::TestOptions options;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg == "--list") {
      for (const auto& entry : jm::test_registry()) std::printf("%s\n", entry.name.c_str());
      return 0;
    }
    if (arg == "--test" && i + 1 < argc) test = argv[++i];
    else if (arg == "--seed" && i + 1 < argc) seed = std::strtoull(argv[++i], nullptr, 0);
    else if (arg == "--out" && i + 1 < argc) options.out_dir = argv[++i];
    else if (arg == "--long") options.long_run = true;
    else if (arg == "--continue-on-assert") options.continue_on_assert = true;
    else if (arg == "--coverage" && i + 1 < argc) options.coverage_file = argv[++i];
  }

  const char* build_name = JM_BUILD == 0 ? "large" : "small";
  for (const auto& entry : jm::test_registry()) {
    if (entry.name != test) continue;
    std::printf("TEST %s build=%s seed=%llu\n", test.c_str(), build_name, (unsigned long long)seed);
    std::fflush(stdout);
    int errors = 0;
    uint64_t cycles = 0;
    std::string reason;
    try {
      jm::Tb tb(JM_BUILD, seed, test, options);
      try {
        tb.reset();
        entry.fn(tb);
      } catch (const jm::TestFailure& failure) {
        reason = failure.what();
        std::printf("[%s] FATAL %s\n", test.c_str(), reason.c_str());
      }
      errors = tb.errors() + (reason.empty() ? 0 : 1);
      cycles = tb.cycle;
    } catch (const jm::TestFailure& failure) {
      std::printf("[%s] FATAL %s\n", test.c_str(), failure.what());
      errors = 1;
    }
    std::printf("%s %s build=%s seed=%llu cycles=%llu errors=%d\n", errors ? "FAIL" : "PASS",
                test.c_str(), build_name, (unsigned long long)seed, (unsigned long long)cycles,
                errors);
    return errors ? 1 : 0;
  }
  std::printf("FAIL unknown test '%s'\n", test.c_str());
  return 2;
}
