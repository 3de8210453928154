#include <algorithm>
#include <string>
#include <vector>

#include "jm_test_util.h"

namespace jm {

namespace {

constexpr uint32_t kRingLog2 = 5;
constexpr uint32_t kMaxCommands = 22;
constexpr uint8_t kPoison = 0xEE;
constexpr uint64_t kSettleCycles = 60000;

enum class Kind { kFence, kLoad, kStore, kPost, kSignal, kOpcode, kRange, kLoadError };

const char* kind_name(Kind kind) {
  switch (kind) {
    case Kind::kFence: return "fence";
    case Kind::kLoad: return "load";
    case Kind::kStore: return "store";
    case Kind::kPost: return "post-process";
    case Kind::kSignal: return "signal";
    case Kind::kOpcode: return "opcode 0x33";
    case Kind::kRange: return "load out of range";
    case Kind::kLoadError: return "load in error window";
  }
  return "?";
}

struct Command {
  Kind kind;
  uint16_t tag;
  uint8_t cause;
  Cmd cmd;
};

struct Access {
  uint64_t issued;
  uint64_t answered;
  uint32_t offset;
  uint32_t value;
  // STATUS read just before the access, ~0 when none was read
  uint32_t status_before;
  // published commands when the access was issued
  uint32_t tail;
};

struct ErrorLatch {
  uint64_t cycle;
  uint32_t position;
  uint8_t cause;
  bool record;
};

class Episode {
 public:
  Episode(Tb& tb, int index) : tb_(tb), index_(index) {}

  void run() {
    try {
      prepare();
      publish_initial();
      stir();
      tb_.note(name() + ": " + std::to_string(published_) + " commands, " + std::to_string(accesses_.size()) +
               " register writes, memory " + memory_mode_);
      settle();
      check();
    } catch (const TestFailure&) {
      if (!checked_) records_ = tb_.dut_records(start_, published_);
      print_case();
      throw;
    }
    if (tb_.errors() != errors_at_start_) print_case();
    close();
  }

 private:
  std::string name() const { return "episode " + std::to_string(index_); }
  uint32_t slot(uint32_t position) const { return (start_ + position) & (tb_.slots - 1); }
  uint32_t position(uint32_t slot_index) const { return (slot_index - start_) & (tb_.slots - 1); }
  uint64_t record_addr(uint32_t position_index) const { return tb_.model.cq_base() + 8ull * slot(position_index); }
  bool is_record(const Transfer& transfer) const {
    uint64_t low = tb_.model.cq_base();
    return transfer.id == kIdRecord && transfer.addr >= low && transfer.addr < low + 8ull * tb_.slots;
  }
  uint32_t record_position(const Transfer& transfer) const {
    return position(uint32_t((transfer.addr - tb_.model.cq_base()) / 8));
  }

  void fail(const std::string& text) { tb_.check(false, name() + ": " + text); }

  uint32_t read_status() {
    uint32_t status = tb_.read_reg(reg::kStatus);
    if (status & reg::kStatusHalted) halted_seen_ = true;
    return status;
  }

  void prepare() {
    errors_at_start_ = tb_.errors();
    tb_.axi.transfers.clear();
    tb_.axi.error_events.clear();
    start_ = tb_.read_reg(reg::kRingHead);
    retired_start_ = tb_.read_reg(reg::kRetired);
    for (uint32_t sem = 0; sem < 16; sem++) tb_.axil_write(reg::kSem0 + 4 * sem, 0);

    // memory timing of this episode
    switch (tb_.random(0, 3)) {
      case 0:
        tb_.axi.cfg = AxiMemCfg{};
        memory_mode_ = "default";
        break;
      case 1: {
        uint32_t latency = tb_.random(20, 80);
        steady_memory(tb_, latency);
        memory_mode_ = "steady " + std::to_string(latency);
        break;
      }
      case 2:
        tb_.axi.cfg = AxiMemCfg{};
        tb_.axi.cfg.bvalid_rate = 0.15;
        memory_mode_ = "slow B";
        break;
      default:
        fast_memory(tb_);
        memory_mode_ = "fast";
        break;
    }

    // completion ring poisoned so that a missing record shows
    std::vector<uint8_t> poison(8ull * tb_.slots, kPoison);
    tb_.axi.mem.write(tb_.model.cq_base(), poison.data(), poison.size());

    uint32_t count = tb_.random(6, kMaxCommands);
    for (uint32_t p = 0; p < count; p++) commands_.push_back(make_command(p));
    if (tb_.random(0, 99) < 35) {
      record_window_ = true;
      record_window_position_ = tb_.random(0, count - 1);
      uint8_t resp = tb_.random(0, 1) ? kSlverr : kDecerr;
      tb_.add_error(record_addr(record_window_position_), record_addr(record_window_position_) + 8, kIdRecord, resp);
    }
  }

  Command make_command(uint32_t p) {
    uint16_t tag = uint16_t(0x4000 + (index_ << 6) + p);
    uint32_t line = tb_.cfg.line_bytes;
    uint32_t spad = p * 0x800;
    uint64_t source = kSourceBase + uint64_t(index_ % 64) * 0x20000 + p * 0x1000;
    uint64_t dest = kDestBase + uint64_t(index_ % 64) * 0x20000 + p * 0x1000;
    uint32_t pick = tb_.random(0, 99);
    if (pick < 18) return {Kind::kFence, tag, 0, cmd_fence(tag)};
    if (pick < 32) return {Kind::kLoad, tag, 0, cmd_load_row(tag, source, spad, tb_.random(16, 600))};
    if (pick < 46) return {Kind::kStore, tag, 0, cmd_store_row(tag, dest, spad, tb_.random(16, 600))};
    if (pick < 56) {
      uint32_t rows = tb_.random(1, 4);
      uint32_t cols = tb_.random(1, line / 4);
      return {Kind::kPost, tag, 0, cmd_post(tag, 0, rows, cols, spad, spad + 0x400, line)};
    }
    if (pick < 72) return {Kind::kSignal, tag, 0, cmd_signal(tag, uint8_t(p % 16), 1u << (p / 16))};
    if (pick < 80) return {Kind::kOpcode, tag, kCauseOpcode, cmd_header(0x33, tag)};
    if (pick < 87) return {Kind::kRange, tag, kCauseRange, cmd_load_row(tag, source, tb_.cfg.spad_bytes - 64, 200)};
    if (load_errors_ < 2) {
      load_errors_++;
      uint64_t addr = kErrorBase + uint64_t(index_ % 64) * 0x20000 + p * 0x1000;
      uint32_t bytes = tb_.random(16, 600);
      uint8_t resp = tb_.random(0, 1) ? kSlverr : kDecerr;
      tb_.add_error(addr, addr + bytes, kIdDmaRead, resp);
      uint8_t cause = resp == kSlverr ? kCauseReadSlverr : kCauseReadDecerr;
      return {Kind::kLoadError, tag, cause, cmd_load_row(tag, addr, spad, bytes)};
    }
    return {Kind::kFence, tag, 0, cmd_fence(tag)};
  }

  // register accesses, each CTRL write preceded by a STATUS read
  void ctrl(uint32_t value) {
    Access access{0, 0, reg::kCtrl, value, read_status(), published_};
    access.issued = tb_.cycle;
    uint8_t resp = tb_.axil_write(reg::kCtrl, value);
    access.answered = tb_.cycle;
    accesses_.push_back(access);
    if (resp != kOkay) fail("CTRL write " + hex(value) + " answered BRESP " + std::to_string(resp));
    if ((value & reg::kCtrlClearError) && (access.status_before & reg::kStatusHalted)) check_clear_taken(access);
  }

  // HALTED read back at once after a CLEAR_ERROR written while halted must come from a newer
  // error, which needs a failed record write or a fetch after the write
  void check_clear_taken(const Access& clear) {
    uint32_t status = read_status();
    if (!(status & reg::kStatusHalted)) return;
    bool newer = false;
    for (const Transfer& transfer : tb_.axi.transfers) {
      if (transfer.cycle < clear.issued) continue;
      newer |= transfer.kind == Transfer::kB && is_record(transfer) && transfer.resp != kOkay;
      newer |= transfer.kind == Transfer::kAr && transfer.id == kIdFetch;
    }
    if (!newer)
      fail("STATUS is " + hex(status) + " right after CLEAR_ERROR (CTRL " + hex(clear.value) + ", cycle " +
           std::to_string(clear.issued) + ") written with STATUS " + hex(clear.status_before) +
           ", and no record error or fetch came in between");
  }

  void publish(uint32_t count) {
    count = std::min<uint32_t>(count, uint32_t(commands_.size()) - published_);
    if (count == 0) return;
    for (uint32_t p = published_; p < published_ + count; p++) tb_.put_cmd(slot(p), commands_[p].cmd);
    Access access{tb_.cycle, 0, reg::kRingTail, slot(published_ + count), ~0u, published_ + count};
    published_ += count;
    uint8_t resp = tb_.axil_write(reg::kRingTail, access.value);
    access.answered = tb_.cycle;
    accesses_.push_back(access);
    if (resp != kOkay) fail("RING_TAIL write answered BRESP " + std::to_string(resp));
  }

  void publish_initial() {
    uint32_t first = std::min<uint32_t>(uint32_t(commands_.size()), tb_.random(3, 10));
    uint32_t writes = tb_.random(1, 3);
    for (uint32_t i = 0; i < writes && published_ < first; i++) {
      publish(i + 1 == writes ? first - published_ : tb_.random(1, first - published_));
      tb_.tick(tb_.random(0, 30));
    }
  }

  uint32_t random_ctrl() {
    uint32_t value = tb_.random(0, 9) < 8 ? reg::kCtrlEnable : 0;
    if (tb_.random(0, 99) < 40) value |= reg::kCtrlAbort;
    if (tb_.random(0, 99) < 45) value |= reg::kCtrlClearError;
    return value;
  }

  // true once (STATUS & mask) == want, false when the limit passes first
  bool poll(uint32_t mask, uint32_t want, uint64_t limit) {
    uint64_t begin = tb_.cycle;
    while (tb_.cycle - begin < limit)
      if ((read_status() & mask) == want) return true;
    return false;
  }

  void disarm() {
    tb_.axi.errors.clear();
    tb_.model.errors.clear();
  }

  void stir() {
    uint32_t actions = tb_.random(4, 12);
    for (uint32_t action = 0; action < actions; action++) {
      uint32_t pick = tb_.random(0, 99);
      uint32_t enable = tb_.random(0, 9) < 8 ? reg::kCtrlEnable : 0;
      if (pick < 15) {
        tb_.tick(tb_.random(0, 200));
      } else if (pick < 40) {
        // act in the first cycles of a halt, often by ABORT then CLEAR_ERROR while it runs
        if (!poll(reg::kStatusHalted, reg::kStatusHalted, 1200)) continue;
        switch (tb_.random(0, 4)) {
          case 0:
          case 1:
            ctrl(enable | reg::kCtrlAbort);
            tb_.tick(tb_.random(0, 40));
            ctrl(reg::kCtrlEnable | reg::kCtrlClearError);
            break;
          case 2:
            ctrl(enable | reg::kCtrlClearError);
            break;
          case 3:
            ctrl(reg::kCtrlEnable | reg::kCtrlAbort | reg::kCtrlClearError);
            break;
          default:
            ctrl(0);
            publish(tb_.random(1, 3));
            ctrl(reg::kCtrlEnable | (tb_.random(0, 1) ? reg::kCtrlClearError : 0));
            break;
        }
      } else if (pick < 58) {
        ctrl(random_ctrl());
      } else if (pick < 72) {
        publish(tb_.random(1, 3));
      } else if (pick < 86) {
        // act in the first cycles of ABORTING
        ctrl(enable | reg::kCtrlAbort);
        switch (tb_.random(0, 3)) {
          case 0:
            ctrl(reg::kCtrlEnable | reg::kCtrlClearError);
            break;
          case 1:
            publish(tb_.random(1, 3));
            ctrl(enable | reg::kCtrlAbort);
            break;
          case 2:
            ctrl(enable ^ reg::kCtrlEnable);
            break;
          default:
            publish(tb_.random(1, 3));
            break;
        }
      } else if (pick < 94) {
        ctrl(tb_.random(0, 1) ? reg::kCtrlClearError : 0);
        tb_.tick(tb_.random(0, 100));
        ctrl(reg::kCtrlEnable);
      } else if (pick < 97) {
        poll(reg::kStatusAborting, 0, 1000);
        ctrl(random_ctrl());
      } else {
        disarm();
        disarm_cycle_ = std::min(disarm_cycle_, tb_.cycle);
      }
    }
    ctrl(reg::kCtrlEnable);
  }

  void settle() {
    uint64_t begin = tb_.cycle;
    for (;;) {
      uint32_t status = read_status();
      uint32_t head = tb_.read_reg(reg::kRingHead);
      bool quiet = !(status & (reg::kStatusAborting | reg::kStatusBusy));
      if (quiet && ((status & reg::kStatusHalted) || head == slot(published_))) break;
      if (tb_.cycle - begin > kSettleCycles) {
        tb_.fatal(name() + ": not idle within " + std::to_string(kSettleCycles) + " cycles, STATUS " +
                  hex(status) + ", RING_HEAD " + std::to_string(head) + ", RING_TAIL " +
                  std::to_string(slot(published_)));
      }
      tb_.tick(tb_.random(5, 30));
    }
    tb_.wait_axi_quiet(2000);
    tb_.tick(20);
  }

  // last OKAY response to the record of a position, 0 when there is none
  uint64_t record_okay(uint32_t p) const {
    uint64_t cycle = 0;
    for (const Transfer& transfer : tb_.axi.transfers)
      if (transfer.kind == Transfer::kB && is_record(transfer) && record_position(transfer) == p &&
          transfer.resp == kOkay)
        cycle = transfer.cycle;
    return cycle;
  }

  uint64_t last_fetch_of(uint32_t p, uint64_t before) const {
    uint64_t addr = tb_.model.ring_base() + 64ull * slot(p);
    uint64_t cycle = 0;
    for (const Transfer& transfer : tb_.axi.transfers) {
      if (transfer.kind != Transfer::kAr || transfer.id != kIdFetch || transfer.cycle > before) continue;
      uint64_t end = transfer.addr + uint64_t(transfer.len + 1) * tb_.cfg.bus_bytes;
      if (addr >= transfer.addr && addr < end) cycle = transfer.cycle;
    }
    return cycle;
  }

  void check() {
    checked_ = true;
    status_ = read_status();
    head_ = position(tb_.read_reg(reg::kRingHead));
    retired_ = tb_.read_reg(reg::kRetired);
    err_cause_ = tb_.read_reg(reg::kErrCause);
    err_index_ = tb_.read_reg(reg::kErrIndex);
    err_addr_ = uint64_t(tb_.read_reg(reg::kErrAddrHi)) << 32 | tb_.read_reg(reg::kErrAddrLo);
    int_status_ = tb_.read_reg(reg::kIntStatus);
    for (uint32_t sem = 0; sem < 16; sem++) sems_[sem] = tb_.read_reg(reg::kSem0 + 4 * sem);
    records_ = tb_.dut_records(start_, published_);
    bool halted = status_ & reg::kStatusHalted;

    if (head_ > published_) {
      fail("RING_HEAD " + std::to_string(slot(head_)) + " lies outside the published slots");
      head_ = published_;
    }

    // error latches seen at the ports
    for (const Transfer& transfer : tb_.axi.transfers) {
      if (transfer.kind != Transfer::kB || !is_record(transfer) || transfer.resp == kOkay) continue;
      uint8_t cause = transfer.resp == kSlverr ? kCauseRecordSlverr : kCauseRecordDecerr;
      latches_.push_back({transfer.cycle, record_position(transfer), cause, true});
      first_record_error_ = std::min(first_record_error_, record_position(transfer));
    }
    for (uint32_t p = 0; p < published_; p++)
      if (landed(p) && records_[p].status == kFailed)
        latches_.push_back({record_okay(p), p, records_[p].cause, false});
    std::sort(latches_.begin(), latches_.end(), [](const ErrorLatch& a, const ErrorLatch& b) { return a.cycle < b.cycle; });

    check_records();
    check_record_order();
    check_error_state(halted);
    check_interrupts(halted);
    check_aborts();
    check_semaphores();
    uint32_t retired = retired_ - retired_start_;
    if (retired != head_)
      fail("RETIRED rose by " + std::to_string(retired) + " while RING_HEAD moved " + std::to_string(head_) + " slots");
  }

  bool landed(uint32_t p) const {
    uint64_t addr = record_addr(p);
    for (uint32_t i = 0; i < 8; i++)
      if (tb_.axi.mem.read8(addr + i) != kPoison) return true;
    return false;
  }

  std::string record_text(uint32_t p) const {
    if (!landed(p)) return "no record";
    const Record& record = records_[p];
    return "slot " + std::to_string(record.slot) + " tag " + hex(record.tag) + " " + status_name(record.status) +
           " " + cause_name(record.cause);
  }

  bool aborted_up_to(uint32_t p) const {
    for (const Access& access : accesses_)
      if (access.offset == reg::kCtrl && (access.value & reg::kCtrlAbort) && access.tail > p) return true;
    return false;
  }

  void check_records() {
    uint32_t slack = first_record_error_ < published_ ? kRecordsInFlight : 0;
    for (uint32_t p = 0; p < published_; p++) {
      const Command& command = commands_[p];
      const Record& record = records_[p];
      std::string where = "position " + std::to_string(p) + " (slot " + std::to_string(slot(p)) + ", " +
                          kind_name(command.kind) + ")";
      if (p >= head_) {
        if (landed(p) && p >= head_ + slack)
          fail(where + " is not retired but holds a record: " + record_text(p));
        continue;
      }
      if (!landed(p)) {
        fail(where + " is retired but has no record");
        continue;
      }
      uint8_t reserved0 = tb_.axi.mem.read8(record_addr(p) + 6);
      uint8_t reserved1 = tb_.axi.mem.read8(record_addr(p) + 7);
      bool named = record.slot == slot(p) && reserved0 == 0 && reserved1 == 0;
      bool legal = command.cause == kCauseNone;
      bool good = false;
      switch (record.status) {
        case kDone:
          legal |= command.kind == Kind::kLoadError && disarm_cycle_ < record_okay(p);
          good = legal && record.tag == command.tag && record.cause == 0;
          break;
        case kFailed:
          good = !legal && record.tag == command.tag && record.cause == command.cause;
          break;
        case kCancelled:
          good = record.tag == 0 && record.cause == 0 && p > 0 &&
                 (records_[p - 1].status == kFailed || records_[p - 1].status == kCancelled);
          break;
        case kAborted:
          good = record.tag == 0 && record.cause == 0 && aborted_up_to(p);
          break;
      }
      if (!named || !good) fail(where + " retired with " + record_text(p));
    }

    // a command that runs after a FAILED one needs a CLEAR_ERROR after it, or an abort that
    // may have come during its drain and so took precedence over the halt
    for (uint32_t f = 0; f < head_; f++) {
      if (records_[f].status != kFailed) continue;
      uint64_t failed = record_okay(f);
      uint64_t fetched = last_fetch_of(f, failed);
      for (uint32_t p = f + 1; p < head_; p++) {
        uint8_t status = records_[p].status;
        if (status == kAborted) break;
        if (status == kCancelled) continue;
        bool cleared = false;
        for (const Access& access : accesses_) {
          if (access.offset != reg::kCtrl || access.issued >= record_okay(p)) continue;
          cleared |= (access.value & reg::kCtrlClearError) && access.issued > failed;
          cleared |= (access.value & reg::kCtrlAbort) && access.issued >= fetched;
        }
        if (!cleared)
          fail("position " + std::to_string(p) + " retired " + status_name(status) + " after the FAILED record of " +
               "position " + std::to_string(f) + " with no CLEAR_ERROR or abort between them");
        break;
      }
    }
  }

  // records go out in ring order, and only a failed record write lets a later pass start over at its slot
  void check_record_order() {
    uint32_t expect = 0;
    uint32_t restart = ~0u;
    uint32_t bad = 0;
    for (const Transfer& transfer : tb_.axi.transfers) {
      if (!is_record(transfer)) continue;
      uint32_t p = record_position(transfer);
      if (transfer.kind == Transfer::kB) {
        if (transfer.resp != kOkay) restart = p;
        continue;
      }
      if (transfer.kind != Transfer::kAw) continue;
      uint32_t tail = 0;
      for (const Access& access : accesses_)
        if (access.offset == reg::kRingTail && access.issued <= transfer.valid_cycle) tail = access.tail;
      std::string text;
      if (p >= tail)
        text = "record AW for position " + std::to_string(p) + " in cycle " + std::to_string(transfer.cycle) +
               " with " + std::to_string(tail) + " commands published";
      else if (p != expect && !(p == restart && p < expect))
        text = "record AW for position " + std::to_string(p) + " in cycle " + std::to_string(transfer.cycle) +
               ", expected position " + std::to_string(expect);
      if (!text.empty() && bad++ < 4) fail(text);
      expect = p + 1;
    }
  }

  void check_error_state(bool halted) {
    uint64_t cleared = 0;
    for (const Access& access : accesses_)
      if (access.offset == reg::kCtrl && (access.value & reg::kCtrlClearError) && access.status_before != ~0u &&
          (access.status_before & reg::kStatusHalted))
        cleared = access.issued;

    if (!halted) {
      if (err_cause_ || err_index_ || err_addr_)
        fail("ERR_CAUSE " + hex(err_cause_) + ", ERR_INDEX " + hex(err_index_) + ", ERR_ADDR " + hex(err_addr_) +
             " with HALTED 0");
    } else {
      // a FAILED command and a record error in its cancel sweep are not ordered by the rules, so
      // any error after the last CLEAR_ERROR may hold the ERR registers.
      const ErrorLatch* match = nullptr;
      bool newer = false;
      for (const ErrorLatch& latch : latches_) {
        if (latch.cycle <= cleared) continue;
        newer = true;
        if (latch.cause == err_cause_ && slot(latch.position) == err_index_) match = &latch;
      }
      if (!newer) {
        fail("HALTED with ERR_CAUSE " + cause_name(uint8_t(err_cause_)) + " at slot " + std::to_string(err_index_) +
             ", but no error came after the CLEAR_ERROR written while halted in cycle " + std::to_string(cleared));
      } else if (!match) {
        fail("ERR_CAUSE " + cause_name(uint8_t(err_cause_)) + " and ERR_INDEX " + std::to_string(err_index_) +
             " match no error after cycle " + std::to_string(cleared));
      } else if (match->record) {
        if (slot(head_) != err_index_)
          fail("RING_HEAD " + std::to_string(slot(head_)) + " is not at the failed record " + std::to_string(err_index_));
        if (err_addr_ != record_addr(match->position)) fail("ERR_ADDR " + hex(err_addr_) + " is not the record address");
      } else if (err_cause_ == kCauseReadSlverr || err_cause_ == kCauseReadDecerr) {
        bool found = false;
        for (const ErrorEvent& event : tb_.axi.error_events)
          found |= event.id == kIdDmaRead && event.burst_addr == err_addr_;
        if (!found) fail("ERR_ADDR " + hex(err_addr_) + " is not a read burst that received an error");
      } else if (err_addr_ != 0) {
        fail("ERR_ADDR " + hex(err_addr_) + " for " + cause_name(uint8_t(err_cause_)));
      }
    }

    // the newest error must still halt the engine unless a CLEAR_ERROR or an abort came after it
    if (latches_.empty() || halted) return;
    const ErrorLatch& last = latches_.back();
    uint64_t fetched = last.record ? last.cycle : last_fetch_of(last.position, last.cycle);
    for (const Access& access : accesses_) {
      if (access.offset != reg::kCtrl) continue;
      if ((access.value & reg::kCtrlClearError) && access.issued >= last.cycle) return;
      if (!last.record && (access.value & reg::kCtrlAbort) && access.issued >= fetched) return;
    }
    fail("not halted after " + cause_name(last.cause) + " at position " + std::to_string(last.position) +
         " in cycle " + std::to_string(last.cycle) + " with no later CLEAR_ERROR or abort");
  }

  void check_interrupts(bool halted) {
    bool aborted = false;
    bool cleared = false;
    for (const Access& access : accesses_) {
      if (access.offset != reg::kCtrl) continue;
      aborted |= (access.value & reg::kCtrlAbort) != 0;
      cleared |= (access.value & reg::kCtrlClearError) != 0;
    }
    bool record_error = first_record_error_ < published_;
    bool error_halt = int_status_ & reg::kIntErrorHalt;
    bool abort_done = int_status_ & reg::kIntAbortDone;
    std::string text = "INT_STATUS " + hex(int_status_);
    if (int_status_ & ~(reg::kIntErrorHalt | reg::kIntAbortDone)) fail(text + " has bits other than 8 and 9");
    if (abort_done != aborted) fail(text + (aborted ? " lacks abort done after ABORT" : " has abort done without ABORT"));
    if ((halted_seen_ || record_error) && !error_halt) fail(text + " lacks error halt after a halt");
    if (error_halt && latches_.empty()) fail(text + " has error halt without an error");
    if (!cleared && error_halt != halted) fail(text + " with STATUS " + hex(status_) + " and no CLEAR_ERROR written");
  }

  void check_aborts() {
    for (const Access& abort : accesses_) {
      if (abort.offset != reg::kCtrl || !(abort.value & reg::kCtrlAbort)) continue;
      bool record_error_before = false;
      bool record_error_after = false;
      for (const ErrorLatch& latch : latches_) {
        if (!latch.record) continue;
        (latch.cycle < abort.issued ? record_error_before : record_error_after) = true;
      }
      if (!record_error_after && head_ < abort.tail)
        fail("ABORT in cycle " + std::to_string(abort.issued) + " with " + std::to_string(abort.tail) +
             " commands published, but RING_HEAD stopped at position " + std::to_string(head_));
      if (record_error_before || abort.tail == 0) continue;

      // the abort ends with the record of its last slot or at a failed record, and no AR and no
      // AW other than a record's may come up before that
      uint32_t last = abort.tail - 1;
      uint64_t end = 0;
      bool done_before = false;
      for (const Transfer& transfer : tb_.axi.transfers) {
        if (transfer.kind != Transfer::kB || !is_record(transfer)) continue;
        if (transfer.cycle < abort.issued) {
          done_before |= record_position(transfer) == last && transfer.resp == kOkay;
          continue;
        }
        if (transfer.resp != kOkay || record_position(transfer) == last) {
          end = transfer.cycle;
          break;
        }
      }
      uint64_t response = abort.answered - 1;
      if (done_before || end <= response) continue;
      for (const Transfer& transfer : tb_.axi.transfers) {
        bool burst = transfer.kind == Transfer::kAr || (transfer.kind == Transfer::kAw && !is_record(transfer));
        if (burst && transfer.valid_cycle > response && transfer.valid_cycle <= end) {
          fail(std::string(transfer.kind == Transfer::kAr ? "AR" : "AW") + " id " + hex(transfer.id) + " " +
               hex(transfer.addr) + " came up in cycle " + std::to_string(transfer.valid_cycle) +
               " during the abort answered in cycle " + std::to_string(response) + " and ending in " +
               std::to_string(end));
          break;
        }
      }
    }
  }

  // each signal adds its own bit once. An ABORTED signal may or may not have added it, and one
  // from the first failed record on may have run again after CLEAR_ERROR.
  void check_semaphores() {
    uint32_t expect[16] = {};
    uint32_t unknown[16] = {};
    for (uint32_t p = 0; p < published_; p++) {
      if (commands_[p].kind != Kind::kSignal) continue;
      uint32_t sem = p % 16;
      uint32_t bit = 1u << (p / 16);
      if (p >= first_record_error_) {
        unknown[sem] = ~0u;
      } else if (p < head_ && records_[p].status == kDone) {
        expect[sem] |= bit;
      } else if (p < head_ && records_[p].status == kAborted) {
        unknown[sem] |= bit;
      }
    }
    for (uint32_t sem = 0; sem < 16; sem++)
      if ((sems_[sem] & ~unknown[sem]) != (expect[sem] & ~unknown[sem]))
        fail("SEM" + std::to_string(sem) + " is " + hex(sems_[sem]) + ", expected " + hex(expect[sem]) +
             (unknown[sem] ? " with bits " + hex(unknown[sem]) + " open" : ""));
  }

  // leave the error and run one fence
  void close() {
    disarm();
    tb_.axi.cfg = AxiMemCfg{};
    if (status_ & reg::kStatusHalted) {
      if (tb_.random(0, 1)) ctrl(reg::kCtrlEnable | reg::kCtrlAbort);
      for (int round = 0; round < 4; round++) {
        ctrl(reg::kCtrlEnable | reg::kCtrlClearError);
        settle();
        if (!(read_status() & reg::kStatusHalted)) break;
      }
    } else {
      settle();
    }
    uint32_t status = read_status();
    if (status & reg::kStatusHalted) fail("still halted after CLEAR_ERROR with every error window removed");

    uint16_t tag = uint16_t(0xF000 + (index_ & 0xFFF));
    uint32_t fence = published_;
    Command closing{Kind::kFence, tag, 0, cmd_fence(tag)};
    if (fence < commands_.size()) commands_[fence] = closing;
    else commands_.push_back(closing);
    publish(1);
    uint64_t begin = tb_.cycle;
    while (tb_.read_reg(reg::kRingHead) != slot(published_)) {
      if (tb_.cycle - begin > 20000) {
        fail("closing fence at slot " + std::to_string(slot(fence)) + " not retired, STATUS " + hex(read_status()));
        tb_.axil_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
        tb_.wait_status(reg::kStatusAborting, 0, 20000);
        break;
      }
      tb_.tick(tb_.random(5, 30));
    }
    Record record = tb_.dut_records(slot(fence), 1)[0];
    if (record.slot != slot(fence) || record.tag != tag || record.status != kDone)
      fail("closing fence retired with slot " + std::to_string(record.slot) + " tag " + hex(record.tag) + " " +
           status_name(record.status));
    status = read_status();
    uint32_t err = tb_.read_reg(reg::kErrCause) | tb_.read_reg(reg::kErrIndex) | tb_.read_reg(reg::kErrAddrLo);
    if (status != 0 || err != 0)
      fail("after the closing fence STATUS is " + hex(status) + " and the ERR registers are " + hex(err));
    tb_.axil_write(reg::kIntStatus, 0x3FF);
    if (!(read_status() & reg::kStatusHalted) && tb_.read_reg(reg::kIntStatus) != 0)
      fail("INT_STATUS not cleared by W1C while idle");
  }

  void print_case() {
    tb_.note("case: seed " + std::to_string(tb_.seed) + ", " + name() + ", ring from slot " + std::to_string(start_) +
             " of " + std::to_string(tb_.slots) + ", memory " + memory_mode_);
    for (uint32_t p = 0; p < commands_.size(); p++) {
      const Command& command = commands_[p];
      std::string line = "  position " + std::to_string(p) + " slot " + std::to_string(slot(p)) + ": " +
                         kind_name(command.kind) + " tag " + hex(command.tag);
      if (record_window_ && p == record_window_position_) line += ", record error window";
      if (p >= published_) line += ", not published";
      else if (!records_.empty()) line += ", " + record_text(p);
      tb_.note(line);
    }
    if (disarm_cycle_ != ~0ull) tb_.note("  error windows removed in cycle " + std::to_string(disarm_cycle_));
    for (const Access& access : accesses_) {
      std::string line = "  cycle " + std::to_string(access.issued) + " to " + std::to_string(access.answered) + ": ";
      if (access.offset == reg::kRingTail) {
        line += "RING_TAIL " + std::to_string(access.value) + " (" + std::to_string(access.tail) + " published)";
      } else {
        line += "CTRL " + hex(access.value) + " after STATUS " + hex(access.status_before) + ", " +
                std::to_string(access.tail) + " published";
      }
      tb_.note(line);
    }
    for (const ErrorLatch& latch : latches_)
      tb_.note("  error " + cause_name(latch.cause) + " at position " + std::to_string(latch.position) +
               " in cycle " + std::to_string(latch.cycle));
    if (!checked_) return;
    tb_.note("  end: STATUS " + hex(status_) + ", RING_HEAD position " + std::to_string(head_) + ", RETIRED +" +
             std::to_string(retired_ - retired_start_) + ", ERR_CAUSE " + hex(err_cause_) + ", ERR_INDEX " +
             std::to_string(err_index_) + ", ERR_ADDR " + hex(err_addr_) + ", INT_STATUS " + hex(int_status_));
  }

  Tb& tb_;
  const int index_;
  int errors_at_start_ = 0;
  std::string memory_mode_;
  uint32_t start_ = 0;
  uint32_t retired_start_ = 0;
  std::vector<Command> commands_;
  uint32_t published_ = 0;
  uint32_t load_errors_ = 0;
  bool record_window_ = false;
  uint32_t record_window_position_ = 0;
  uint64_t disarm_cycle_ = ~0ull;
  std::vector<Access> accesses_;
  bool halted_seen_ = false;

  // state at the end of the episode
  bool checked_ = false;
  uint32_t status_ = 0;
  uint32_t head_ = 0;
  uint32_t retired_ = 0;
  uint32_t err_cause_ = 0;
  uint32_t err_index_ = 0;
  uint64_t err_addr_ = 0;
  uint32_t int_status_ = 0;
  uint32_t sems_[16] = {};
  std::vector<Record> records_;
  std::vector<ErrorLatch> latches_;
  uint32_t first_record_error_ = ~0u;
};

}  // namespace

// random CTRL and RING_TAIL writes around halts and aborts
JM_TEST(ctl_random_halt_abort) {
  tb.setup_ring(kRingBase, kRingLog2, kCqBase);
  tb.write_reg(reg::kIntEnable, 0x3FF);
  tb.enable();
  tb.axi.log_transfers = true;
  int episodes = tb.options.long_run ? 120 : 12;
  for (int index = 0; index < episodes; index++) Episode(tb, index).run();
}

}  // namespace jm
