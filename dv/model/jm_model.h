#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "jm_sparse_mem.h"

namespace jm {

namespace reg {
constexpr uint32_t kId = 0x000;
constexpr uint32_t kVersion = 0x004;
constexpr uint32_t kConfig0 = 0x008;
constexpr uint32_t kConfig1 = 0x00C;
constexpr uint32_t kCtrl = 0x010;
constexpr uint32_t kStatus = 0x014;
constexpr uint32_t kRingBaseLo = 0x020;
constexpr uint32_t kRingBaseHi = 0x024;
constexpr uint32_t kRingSize = 0x028;
constexpr uint32_t kRingHead = 0x02C;
constexpr uint32_t kRingTail = 0x030;
constexpr uint32_t kCqBaseLo = 0x034;
constexpr uint32_t kCqBaseHi = 0x038;
constexpr uint32_t kRetired = 0x03C;
constexpr uint32_t kErrCause = 0x040;
constexpr uint32_t kErrIndex = 0x044;
constexpr uint32_t kErrAddrLo = 0x048;
constexpr uint32_t kErrAddrHi = 0x04C;
constexpr uint32_t kIntStatus = 0x050;
constexpr uint32_t kIntEnable = 0x054;
constexpr uint32_t kCyclesLo = 0x060;
constexpr uint32_t kCyclesHi = 0x064;
constexpr uint32_t kActiveLo = 0x068;
constexpr uint32_t kActiveHi = 0x06C;
constexpr uint32_t kSem0 = 0x080;

constexpr uint32_t kCtrlEnable = 1u << 0;
constexpr uint32_t kCtrlAbort = 1u << 1;
constexpr uint32_t kCtrlClearError = 1u << 2;
constexpr uint32_t kStatusBusy = 1u << 0;
constexpr uint32_t kStatusHalted = 1u << 1;
constexpr uint32_t kStatusAborting = 1u << 2;
constexpr uint32_t kIntErrorHalt = 1u << 8;
constexpr uint32_t kIntAbortDone = 1u << 9;
}  // namespace reg

enum Opcode : uint8_t {
  kOpLoad = 1,
  kOpStore = 2,
  kOpMatmul = 3,
  kOpPost = 4,
  kOpWait = 5,
  kOpSignal = 6,
  kOpFence = 7,
  kOpInterrupt = 8,
};

enum Status : uint8_t { kDone = 0, kFailed = 1, kCancelled = 2, kAborted = 3 };

enum Cause : uint8_t {
  kCauseNone = 0,
  kCauseOpcode = 1,
  kCauseField = 2,
  kCauseRange = 3,
  kCauseReadSlverr = 4,
  kCauseReadDecerr = 5,
  kCauseWriteSlverr = 6,
  kCauseWriteDecerr = 7,
  kCauseFetchSlverr = 8,
  kCauseFetchDecerr = 9,
  kCauseRecordSlverr = 10,
  kCauseRecordDecerr = 11,
};

enum AxiResp : uint8_t { kOkay = 0, kSlverr = 2, kDecerr = 3 };

// completion record writes that can be outstanding at a time
constexpr int kRecordsInFlight = 4;

// traffic classes by AXI ID
enum AxiId : uint8_t { kIdFetch = 0x0, kIdDmaRead = 0x4, kIdRecord = 0x8, kIdDmaWrite = 0xC };

struct BuildCfg {
  int build;
  uint32_t rows;
  uint32_t cols;
  uint32_t lanes;
  uint32_t spad_bytes;
  uint32_t line_bytes;
  uint32_t bus_bytes;

  static BuildCfg make(int build);
  uint32_t config0() const { return rows | (cols << 8) | (lanes << 16); }
  uint32_t config1() const { return (spad_bytes / 1024) | ((bus_bytes * 8) << 16); }
};

// an address range [low, high) that answers with resp for the chosen ID
struct ErrRange {
  uint64_t low;
  uint64_t high;
  uint8_t resp;
  uint8_t id;
};

struct Record {
  uint16_t slot;
  uint16_t tag;
  uint8_t status;
  uint8_t cause;
};

std::string cause_name(uint8_t cause);
std::string status_name(uint8_t status);
std::string decode_command(const uint8_t* bytes);

class Model {
 public:
  explicit Model(const BuildCfg& cfg);

  void reset();
  uint32_t reg_read(uint32_t offset) const;
  uint8_t reg_write(uint32_t offset, uint32_t value, uint8_t strobe = 0xF);
  bool reg_defined(uint32_t offset) const;

  // execute commands until the ring is empty, a wait blocks or the engine halts
  void run();
  // retire at most this many more commands in run(), negative for no limit
  void set_retire_limit(int count) { retire_limit_ = count; }
  void abort();
  // An ABORT written through reg_write stays open until the design shows STATUS.ABORTING 0.
  // A CLEAR_ERROR written in between keeps an error that an ABORTED record latched.
  void end_abort() { aborting_ = false; }
  // fail the command at the head with a cause seen on the design, for random error injection
  void fail_head(uint8_t cause);

  bool blocked() const { return blocked_; }
  bool halted() const { return halted_; }
  bool idle() const { return !blocked_ && (halted_ || !enable_ || head_ == tail_); }
  uint32_t head() const { return head_; }
  uint32_t tail() const { return tail_; }
  uint32_t slots() const { return 1u << ring_size_; }
  uint64_t ring_base() const { return ring_base_; }
  uint64_t cq_base() const { return cq_base_; }
  bool err_addr_known() const { return err_addr_known_; }

  const BuildCfg cfg;
  SparseMem mem;
  SparseMem mem_undefined;
  std::vector<uint8_t> spad;
  std::vector<uint8_t> spad_undefined;
  std::vector<ErrRange> errors;
  std::vector<Record> records;
  uint64_t matmuls = 0;
  uint64_t active_rows = 0;
  // block sums and accumulator adds of FP matmuls are appended here when set
  std::string fp_log_path;
  // output conversion, channel vectors, special functions and post-process as specified for the
  // finished design; when false they fail with FIELD as the design is built now
  bool conversion_built = true;
  // when false, matmuls with a transposed operand fail with FIELD
  bool full_matmul = true;
  // Pairs of commands whose memory accesses meet with no fence, signal, interrupt or empty ring
  // between them. Their order is undefined, so a ring that holds one can give results other
  // than the model's once commands overlap.
  std::vector<std::string> memory_hazards;

 private:
  struct MemAccess {
    uint64_t low;
    uint64_t high;
    uint32_t slot;
    bool write;
  };
  void run_ring();
  void track_memory(uint32_t slot, const uint8_t* bytes);
  void add_access(uint32_t slot, uint64_t low, uint64_t high, bool write);
  void clear_accesses() {
    epoch_accesses_.clear();
    longest_access_ = 0;
  }
  bool error_hit(uint64_t addr, uint64_t bytes, uint8_t id, uint8_t* resp) const;
  bool execute(uint32_t slot, const uint8_t* bytes, uint8_t* cause);
  uint8_t check_dma(const uint8_t* bytes) const;
  uint8_t check_matmul(const uint8_t* bytes) const;
  uint8_t check_sync(const uint8_t* bytes) const;
  bool exec_load(const uint8_t* bytes, uint8_t* cause);
  bool exec_store(const uint8_t* bytes, uint8_t* cause);
  bool exec_matmul(const uint8_t* bytes, uint8_t* cause);
  void write_matmul_c(const uint8_t* bytes, const std::vector<uint32_t>& acc, uint8_t kind,
                      bool undefined, uint64_t c_base, bool to_memory, SparseMem* written);
  void mark_destination_undefined(const uint8_t* bytes);
  uint8_t check_matmul_output(const uint8_t* bytes, bool range) const;
  uint8_t check_post(const uint8_t* bytes) const;
  void exec_post(const uint8_t* bytes);
  void mark_post_undefined(const uint8_t* bytes);
  uint32_t spad_read32(uint64_t addr, bool* undefined) const;
  bool write_record(uint32_t slot, uint16_t tag, uint8_t status, uint8_t cause);
  void fail(uint32_t slot, uint16_t tag, uint8_t cause);
  void latch_error(uint8_t cause, uint32_t index, bool addr_known);
  uint32_t mask() const { return slots() - 1; }

  uint32_t ctrl_ = 0;
  bool enable_ = false;
  bool halted_ = false;
  bool blocked_ = false;
  bool aborting_ = false;
  bool abort_latched_ = false;
  uint64_t ring_base_ = 0;
  uint32_t ring_size_ = 1;
  uint32_t head_ = 0;
  uint32_t tail_ = 0;
  uint64_t cq_base_ = 0;
  uint32_t retired_ = 0;
  uint32_t err_cause_ = 0;
  uint32_t err_index_ = 0;
  bool err_addr_known_ = true;
  uint32_t int_status_ = 0;
  uint32_t int_enable_ = 0;
  uint32_t sem_[16] = {};
  int retire_limit_ = -1;
  // accesses since the last ordering point by start address, and the longest of them
  std::multimap<uint64_t, MemAccess> epoch_accesses_;
  uint64_t longest_access_ = 0;
};

// bytes where the two images differ outside the undefined mask, at most limit of them
struct MemDiff {
  uint64_t addr;
  uint8_t expected;
  uint8_t actual;
};
std::vector<MemDiff> compare_mem(const SparseMem& expected, const SparseMem& actual,
                                 const SparseMem& undefined, size_t limit);

}  // namespace jm
