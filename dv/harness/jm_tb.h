#pragma once

#include <cstdint>
#include <functional>
#include <initializer_list>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "jm_axi_mem.h"
#include "jm_model.h"
#include "jm_ring.h"

class Vjm_mxu_top;
class VerilatedContext;

namespace jm {

struct TestFailure : std::runtime_error {
  explicit TestFailure(const std::string& text) : std::runtime_error(text) {}
};

// Writes go out on AW and W in list order and reads on AR in list order, each channel on its
// own. A write counts as accepted in the later of its AW and W handshakes.
struct AxilRequest {
  bool write;
  uint32_t offset;
  uint32_t value = 0;
  uint8_t strobe = 0xF;
};

struct AxilResult {
  uint64_t accepted = 0;
  uint64_t response = 0;
  uint8_t resp = 0;
  uint32_t data = 0;
};

struct TestOptions {
  bool long_run = false;
  std::string out_dir = ".";
  bool continue_on_assert = false;
  std::string coverage_file;
};

class Tb {
 public:
  Tb(int build, uint64_t seed, const std::string& name, const TestOptions& options);
  ~Tb();

  // clock and reset
  void tick(uint64_t cycles = 1);
  void reset(uint64_t cycles = 8);
  void assert_reset();
  void release_reset();
  // rst_n pulsed while the memory model keeps running and keeps its transfers
  void reset_engine_alone(uint64_t cycles = 8);

  // register port
  uint8_t axil_write(uint32_t offset, uint32_t value, uint8_t strobe = 0xF);
  uint32_t axil_read(uint32_t offset, uint8_t* resp = nullptr);
  // AW and W in the first cycle and BREADY held, with no random delays
  uint8_t axil_write_fixed(uint32_t offset, uint32_t value);
  void write_reg(uint32_t offset, uint32_t value, uint8_t strobe = 0xF);
  // several accesses in flight, see AxilRequest
  std::vector<AxilResult> axil_overlap(const std::vector<AxilRequest>& requests,
                                       uint32_t ready_hold, uint32_t max_gap);
  uint32_t read_reg(uint32_t offset);
  uint64_t read_counter(uint32_t low_offset);

  // memory and ring
  void mem_write(uint64_t addr, const void* data, uint64_t bytes);
  void mem_random(uint64_t addr, uint64_t bytes);
  void setup_ring(uint64_t ring_base, uint32_t log2_slots, uint64_t cq_base);
  void put_cmd(uint32_t slot, const Cmd& cmd);
  void submit(const std::vector<Cmd>& cmds);
  void enable();
  void add_error(uint64_t low, uint64_t high, uint8_t id, uint8_t resp);

  // waits, each with its own cycle bound
  void wait_idle(uint64_t max_cycles);
  void wait_head(uint32_t head, uint64_t max_cycles);
  void wait_status(uint32_t mask, uint32_t value, uint64_t max_cycles);
  void wait_axi_quiet(uint64_t max_cycles);

  // checks
  void check(bool condition, const std::string& text);
  [[noreturn]] void fatal(const std::string& text);
  void run_model();
  void compare_with_model();
  void check_records(uint32_t first_slot, uint32_t count);
  // The next record of slot must find no burst of these IDs outstanding when its AWVALID rises,
  // and none may come after it before cycle until (the start of a later command of those IDs).
  size_t watch_record(uint32_t slot, std::initializer_list<uint8_t> ids);
  void check_record_watch(size_t index, const std::string& what, uint64_t until = ~0ull);
  std::vector<Record> dut_records(uint32_t first_slot, uint32_t count);
  void dump(const std::string& name, const void* data, uint64_t bytes);
  void note(const std::string& text);
  int errors() const { return errors_; }

  const BuildCfg cfg;
  const TestOptions options;
  const std::string name;
  const uint64_t seed;
  Model model;
  AxiMem axi;
  std::mt19937_64 rng;
  uint64_t cycle = 0;
  bool reset_asserted = true;
  std::vector<std::string> ring_log;
  bool irq_checked = true;
  uint32_t slots = 2;
  // driven on AWPROT and ARPROT
  uint8_t axil_prot = 0;

  uint32_t random(uint32_t low, uint32_t high) {
    return std::uniform_int_distribution<uint32_t>(low, high)(rng);
  }

 private:
  uint8_t axil_write_timed(uint32_t offset, uint32_t value, uint8_t strobe, bool random_timing);
  void sample_master(AxiMasterOut& out);
  void drive_master(const AxiMasterIn& in);
  void check_reset_outputs();
  void check_small_writes();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vjm_mxu_top> top_;
  int errors_ = 0;
  uint64_t assertion_errors_ = 0;
  uint64_t reset_release_cycle_ = 0;
  bool memory_runs_in_reset_ = false;

  // register port state
  bool aw_valid_ = false;
  bool w_valid_ = false;
  bool b_ready_ = false;
  bool ar_valid_ = false;
  bool r_ready_ = false;
  uint32_t aw_addr_ = 0;
  uint32_t w_data_ = 0;
  uint8_t w_strb_ = 0;
  uint32_t ar_addr_ = 0;
  bool aw_fire_ = false;
  bool w_fire_ = false;
  bool b_fire_ = false;
  bool ar_fire_ = false;
  bool r_fire_ = false;
  uint8_t b_resp_ = 0;
  uint8_t r_resp_ = 0;
  uint32_t r_data_ = 0;
};

using TestFn = std::function<void(Tb&)>;
struct TestEntry {
  std::string name;
  TestFn fn;
};
std::vector<TestEntry>& test_registry();
struct TestRegistrar {
  TestRegistrar(const char* name, TestFn fn) { test_registry().push_back({name, fn}); }
};
#define JM_TEST(name)                                         \
  static void test_##name(jm::Tb& tb);                        \
  static jm::TestRegistrar registrar_##name(#name, test_##name); \
  static void test_##name(jm::Tb& tb)

std::string hex(uint64_t value);

}  // namespace jm
