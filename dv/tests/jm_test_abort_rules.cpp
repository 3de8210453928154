#include <algorithm>
#include <string>

#include "jm_test_follow.h"
#include "jm_test_mm.h"

namespace jm {

namespace {

// ABORT with AW and W in the first cycle and BREADY held; returns the cycle of its response
uint64_t abort_fixed(Tb& tb) {
  uint8_t resp = tb.axil_write_fixed(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  tb.check(resp == kOkay, "ABORT write answered BRESP " + std::to_string(resp));
  return tb.cycle - 1;
}

void expect_record(Tb& tb, uint32_t slot, uint16_t tag, uint8_t status, uint8_t cause) {
  Record record = tb.dut_records(slot, 1)[0];
  tb.check(record.slot == slot && record.tag == tag && record.status == status && record.cause == cause,
           "record " + std::to_string(slot) + " is slot " + std::to_string(record.slot) + " tag " +
               hex(record.tag) + " " + status_name(record.status) + " " + cause_name(record.cause) +
               ", expected tag " + hex(tag) + " " + status_name(status) + " " + cause_name(cause));
}

void expect_aborted(Tb& tb, uint32_t first, uint32_t end) {
  for (uint32_t slot = first; slot != end; slot = (slot + 1) % tb.slots)
    expect_record(tb, slot, 0, kAborted, kCauseNone);
}

void expect_reg(Tb& tb, uint32_t offset, const std::string& name, uint32_t want) {
  uint32_t got = tb.read_reg(offset);
  tb.check(got == want, name + " is " + hex(got) + ", expected " + hex(want));
}

// AR, or AW other than a record's, whose VALID rose after cycle response
void expect_no_burst_after(Tb& tb, uint64_t response, const std::string& what) {
  uint32_t late = 0;
  std::string listing;
  for (const Transfer& transfer : tb.axi.transfers) {
    bool burst = transfer.kind == Transfer::kAr || (transfer.kind == Transfer::kAw && transfer.id != kIdRecord);
    if (!burst || transfer.valid_cycle <= response) continue;
    if (late++ < 8)
      listing += std::string(late > 1 ? ", " : "") + (transfer.kind == Transfer::kAr ? "AR" : "AW") + " id " +
                 hex(transfer.id) + " " + hex(transfer.addr) + " in cycle " + std::to_string(transfer.cycle);
  }
  tb.check(late == 0, what + ": " + std::to_string(late) + " bursts came up after the ABORT response in cycle " +
                          std::to_string(response) + ": " + listing);
}

const Transfer* find_transfer(Tb& tb, size_t from, Transfer::Kind kind, uint8_t id, uint64_t addr) {
  for (size_t i = from; i < tb.axi.transfers.size(); i++) {
    const Transfer& transfer = tb.axi.transfers[i];
    if (transfer.kind == kind && transfer.id == id && transfer.addr == addr) return &transfer;
  }
  return nullptr;
}

const Transfer* wait_transfer(Tb& tb, size_t from, Transfer::Kind kind, uint8_t id, uint64_t addr,
                              const std::string& what) {
  uint64_t start = tb.cycle;
  for (;;) {
    const Transfer* transfer = find_transfer(tb, from, kind, id, addr);
    if (transfer) return transfer;
    if (tb.cycle - start > 5000) tb.fatal(what + " not seen");
    tb.tick();
  }
}

enum class HaltBy { kOpcode, kRecord };

struct Halt {
  uint32_t first;
  uint32_t failing;
  uint16_t tag;
};

// Fence, failing command, fence. The middle one fails decode with opcode 0x33, or is a fence
// whose record write is answered resp. The record window is taken away once halted.
Halt halt_engine(Tb& tb, HaltBy by, uint8_t resp, uint16_t tag) {
  Halt halt{tb.model.head(), (tb.model.head() + 1) % tb.slots, tag};
  uint64_t record_addr = tb.model.cq_base() + 8ull * halt.failing;
  if (by == HaltBy::kRecord) tb.add_error(record_addr, record_addr + 8, kIdRecord, resp);
  Cmd middle = by == HaltBy::kOpcode ? cmd_header(0x33, uint16_t(tag + 1)) : cmd_fence(uint16_t(tag + 1));
  tb.submit({cmd_fence(tag), middle, cmd_fence(uint16_t(tag + 2))});
  tb.wait_idle(budget(400));
  tb.check(tb.model.halted(), "the model did not halt");

  bool record = by == HaltBy::kRecord;
  uint8_t cause = record ? (resp == kSlverr ? kCauseRecordSlverr : kCauseRecordDecerr) : kCauseOpcode;
  expect_reg(tb, reg::kStatus, "STATUS at the halt", reg::kStatusHalted);
  expect_reg(tb, reg::kErrCause, "ERR_CAUSE at the halt", cause);
  expect_reg(tb, reg::kErrIndex, "ERR_INDEX at the halt", halt.failing);
  expect_reg(tb, reg::kErrAddrLo, "ERR_ADDR_LO at the halt", record ? uint32_t(record_addr) : 0);
  expect_record(tb, halt.first, tag, kDone, kCauseNone);
  if (record) {
    expect_reg(tb, reg::kRingHead, "RING_HEAD at the halt", halt.failing);
  } else {
    expect_record(tb, halt.failing, uint16_t(tag + 1), kFailed, kCauseOpcode);
    expect_record(tb, (halt.first + 2) % tb.slots, 0, kCancelled, kCauseNone);
    expect_reg(tb, reg::kRingHead, "RING_HEAD at the halt", (halt.first + 3) % tb.slots);
  }
  tb.compare_with_model();

  tb.axi.errors.clear();
  tb.model.errors.clear();
  tb.write_reg(reg::kIntStatus, 0x3FF);
  return halt;
}

// six fences behind the halt, so that the abort has records to write
uint32_t publish_fences(Tb& tb, const Halt& halt) {
  std::vector<Cmd> fences;
  for (uint16_t i = 3; i < 9; i++) fences.push_back(cmd_fence(uint16_t(halt.tag + i)));
  tb.submit(fences);
  return tb.model.tail();
}

uint16_t slot_tag(Tb& tb, const Halt& halt, uint32_t slot) {
  return uint16_t(halt.tag + (slot + tb.slots - halt.first) % tb.slots);
}

// CTRL write with AW and W in the first cycle, mirrored into the model
uint64_t ctrl_fixed(Tb& tb, uint32_t value, const char* what) {
  uint8_t resp = tb.axil_write_fixed(reg::kCtrl, value);
  tb.check(resp == kOkay, std::string(what) + " write answered BRESP " + std::to_string(resp));
  tb.model.reg_write(reg::kCtrl, value);
  return tb.cycle - 1;
}

void expect_first_fetch(Tb& tb, size_t from, uint32_t head, const std::string& what) {
  const Transfer* fetch = nullptr;
  for (size_t i = from; i < tb.axi.transfers.size() && !fetch; i++)
    if (tb.axi.transfers[i].kind == Transfer::kAr && tb.axi.transfers[i].id == kIdFetch) fetch = &tb.axi.transfers[i];
  uint64_t want = tb.model.ring_base() + 64ull * head;
  tb.check(fetch && fetch->addr == want, "first fetch " + what + " reads " +
                                             (fetch ? hex(fetch->addr) : std::string("nothing")) +
                                             ", expected RING_HEAD at " + hex(want));
}

// The next fence must run without another CLEAR_ERROR.
void fence_after_abort(Tb& tb, const Halt& halt) {
  uint32_t head = tb.model.head();
  size_t from = tb.axi.transfers.size();
  tb.submit({cmd_fence(uint16_t(halt.tag + 9))});
  tb.wait_idle(budget(400));
  expect_record(tb, head, uint16_t(halt.tag + 9), kDone, kCauseNone);
  expect_first_fetch(tb, from, head, "after the abort");
  tb.compare_with_model();
  tb.write_reg(reg::kIntStatus, 0x3FF);
}

// Halt, ABORT abort_delay cycles after the RING_TAIL write, CLEAR_ERROR clear_delay cycles
// after the STATUS read that follows the ABORT. Returns whether the CLEAR_ERROR was answered
// while the abort still ran.
bool clear_during_abort_round(Tb& tb, HaltBy by, uint8_t resp, uint32_t abort_delay, uint32_t clear_delay,
                              uint16_t tag) {
  tb.axi.transfers.clear();
  Halt halt = halt_engine(tb, by, resp, tag);
  uint32_t from = tb.model.head();
  uint32_t end = publish_fences(tb, halt);

  tb.tick(abort_delay);
  uint64_t response = ctrl_fixed(tb, reg::kCtrlEnable | reg::kCtrlAbort, "ABORT");
  uint32_t status = tb.read_reg(reg::kStatus);
  tb.check(status & reg::kStatusAborting, "STATUS is " + hex(status) + " after the ABORT, expected ABORTING");
  tb.tick(clear_delay);
  ctrl_fixed(tb, reg::kCtrlEnable | reg::kCtrlClearError, "CLEAR_ERROR");

  // HALTED and ERR_CAUSE read 0 at once, also while the abort runs
  status = tb.read_reg(reg::kStatus);
  bool during = status & reg::kStatusAborting;
  uint32_t want = during ? reg::kStatusBusy | reg::kStatusAborting : 0;
  tb.check(status == want, "STATUS is " + hex(status) + " right after CLEAR_ERROR, expected " + hex(want));
  expect_reg(tb, reg::kErrCause, "ERR_CAUSE right after CLEAR_ERROR", 0);

  tb.wait_status(reg::kStatusBusy | reg::kStatusAborting, 0, budget(1000));
  tb.wait_axi_quiet(1000);
  expect_aborted(tb, from, end);
  expect_reg(tb, reg::kRingHead, "RING_HEAD after the abort", end);
  expect_reg(tb, reg::kIntStatus, "INT_STATUS after the abort", reg::kIntAbortDone);
  expect_reg(tb, reg::kErrCause, "ERR_CAUSE after the abort", 0);
  expect_reg(tb, reg::kErrIndex, "ERR_INDEX after the abort", 0);
  expect_reg(tb, reg::kErrAddrLo, "ERR_ADDR_LO after the abort", 0);
  expect_reg(tb, reg::kErrAddrHi, "ERR_ADDR_HI after the abort", 0);
  status = tb.read_reg(reg::kStatus);
  tb.check(status == 0, "STATUS is " + hex(status) + " after the abort, expected 0");
  expect_no_burst_after(tb, response, "abort after the halt");

  // A halt left standing is cleared on the design alone, so that the sweep goes on and each
  // round reports its own outcome.
  if (status & reg::kStatusHalted) tb.axil_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlClearError);
  tb.compare_with_model();
  fence_after_abort(tb, halt);
  return during;
}

void sweep_clear_during_abort(Tb& tb, HaltBy by) {
  start_engine(tb, 4);
  steady_memory(tb, 60);
  tb.axi.log_transfers = true;
  bool large = tb.cfg.rows == 64;
  std::vector<uint32_t> abort_delays = large ? std::vector<uint32_t>{0, 7, 20} : std::vector<uint32_t>{0, 3, 7, 12, 20};
  std::vector<uint32_t> clear_delays =
      large ? std::vector<uint32_t>{0, 2, 5, 13, 30} : std::vector<uint32_t>{0, 1, 2, 3, 5, 8, 13, 21, 30};
  int during = 0;
  int after = 0;
  int round = 0;
  for (uint32_t abort_delay : abort_delays) {
    for (uint32_t clear_delay : clear_delays) {
      int errors = tb.errors();
      uint8_t resp = round % 2 ? kDecerr : kSlverr;
      uint16_t tag = uint16_t(0x1000 + 0x10 * round);
      (clear_during_abort_round(tb, by, resp, abort_delay, clear_delay, tag) ? during : after)++;
      if (tb.errors() != errors)
        tb.note("round " + std::to_string(round) + ": ABORT " + std::to_string(abort_delay) + " cycles after "
                "RING_TAIL, CLEAR_ERROR " + std::to_string(clear_delay) + " cycles after the STATUS read" +
                (by == HaltBy::kRecord ? std::string(", record answered ") + (resp == kSlverr ? "SLVERR" : "DECERR")
                                       : std::string()));
      round++;
    }
  }
  tb.note(std::to_string(during) + " rounds with CLEAR_ERROR answered while ABORTING was 1, " +
          std::to_string(after) + " after the abort had ended");
  tb.check(during > 0, "no CLEAR_ERROR was answered during the abort, so the case was not driven");
}

}  // namespace

// A second ABORT while the first still writes its records takes the fences added since
JM_TEST(abort_again_while_aborting) {
  steady_memory(tb, 60);
  tb.setup_ring(kRingBase, 4, kCqBase);
  tb.write_reg(reg::kIntEnable, 0x3FF);
  tb.enable();
  tb.axi.log_transfers = true;

  const uint8_t kSem = 5;
  std::vector<Cmd> cmds{cmd_wait(0x10, kSem, 1)};
  for (uint16_t i = 1; i < 5; i++) cmds.push_back(cmd_fence(uint16_t(0x10 + i)));
  tb.submit(cmds);
  tb.tick(400);
  expect_reg(tb, reg::kRingHead, "RING_HEAD behind the blocked wait", 0);

  uint64_t first_response = abort_fixed(tb);
  tb.model.reg_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  uint32_t status = tb.read_reg(reg::kStatus);
  tb.check(status & reg::kStatusAborting, "STATUS is " + hex(status) + " after the first ABORT, expected ABORTING");

  // fences 5 to 7 and RING_TAIL 8 while the first abort is still open
  for (uint32_t slot = 5; slot < 8; slot++) tb.put_cmd(slot, cmd_fence(uint16_t(0x10 + slot)));
  tb.write_reg(reg::kRingTail, 8);
  status = tb.read_reg(reg::kStatus);
  tb.check(status & reg::kStatusAborting,
           "STATUS is " + hex(status) + " before the second ABORT, so the case was not driven");
  abort_fixed(tb);
  tb.model.reg_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  status = tb.read_reg(reg::kStatus);
  tb.check(status & reg::kStatusAborting, "STATUS is " + hex(status) + " after the second ABORT, expected ABORTING");

  tb.wait_status(reg::kStatusBusy | reg::kStatusAborting, 0, budget(1000));
  tb.tick(200);
  expect_aborted(tb, 0, 8);
  expect_reg(tb, reg::kRingHead, "RING_HEAD", 8);
  expect_reg(tb, reg::kIntStatus, "INT_STATUS", reg::kIntAbortDone);
  expect_reg(tb, reg::kSem0 + 4 * kSem, "SEM5", 0);
  expect_no_burst_after(tb, first_response, "two aborts");
  tb.wait_idle(budget(100));
  tb.compare_with_model();

  tb.write_reg(reg::kIntStatus, 0x3FF);
  tb.submit({cmd_fence(0x20), cmd_signal(0x21, kSem, 1)});
  tb.wait_idle(budget(200));
  tb.compare_with_model();
}

// ABORT landing as the cancel sweep of an OPCODE failure reaches the RING_TAIL of the error,
// with one more fence published after the failure. Each round writes the ABORT a cycle later.
JM_TEST(abort_at_sweep_end) {
  steady_memory(tb, 1);
  tb.setup_ring(kRingBase, 4, kCqBase);
  tb.write_reg(reg::kIntEnable, 0x3FF);
  tb.write_reg(reg::kRingTail, 6);
  tb.write_reg(reg::kRingHead, 6);
  tb.enable();
  tb.axi.log_transfers = true;
  uint64_t cq = tb.model.cq_base();

  const int kRounds = 12;
  int early = 0;
  int late = 0;
  for (int round = 0; round < kRounds; round++) {
    uint32_t failing = tb.model.head();
    uint32_t cancelled = (failing + 1) % tb.slots;
    uint32_t added = (failing + 2) % tb.slots;
    uint32_t end = (failing + 3) % tb.slots;
    std::string what = "round " + std::to_string(round);
    tb.put_cmd(failing, cmd_header(0x66, uint16_t(0x30 + round)));
    tb.put_cmd(cancelled, cmd_fence(uint16_t(0x40 + round)));
    tb.put_cmd(added, cmd_fence(uint16_t(0x50 + round)));
    tb.axi.transfers.clear();
    tb.write_reg(reg::kRingTail, added);

    // the tail moves once the failure is known, so the sweep keeps its own end
    uint64_t failed_aw = wait_transfer(tb, 0, Transfer::kAw, kIdRecord, cq + 8ull * failing, "FAILED record")->cycle;
    tb.axil_write_fixed(reg::kRingTail, end);
    uint64_t written = tb.cycle;
    while (tb.cycle < written + round) tb.tick();
    uint64_t response = abort_fixed(tb);
    tb.wait_status(reg::kStatusBusy | reg::kStatusAborting, 0, budget(200));
    tb.wait_axi_quiet(200);
    tb.tick(50);

    const Transfer* cancel_aw = find_transfer(tb, 0, Transfer::kAw, kIdRecord, cq + 8ull * cancelled);
    const Transfer* cancel_b = find_transfer(tb, 0, Transfer::kB, kIdRecord, cq + 8ull * cancelled);
    uint64_t sweep_end = cancel_b ? cancel_b->cycle : 0;
    tb.note(what + ": FAILED AW in cycle " + std::to_string(failed_aw) + ", CANCELLED AW " +
            (cancel_aw ? std::to_string(cancel_aw->cycle) : "none") + " and B " +
            (cancel_b ? std::to_string(sweep_end) : "none") + ", ABORT response " + std::to_string(response));

    auto records = tb.dut_records(failing, 3);
    expect_record(tb, failing, uint16_t(0x30 + round), kFailed, kCauseOpcode);
    bool swept = records[1].status == kCancelled;
    if (cancel_aw && cancel_aw->valid_cycle <= response)
      expect_record(tb, cancelled, 0, kCancelled, kCauseNone);
    else
      tb.check(records[1].status == kCancelled || records[1].status == kAborted,
               what + ": record " + std::to_string(cancelled) + " is " + status_name(records[1].status));
    expect_record(tb, added, 0, kAborted, kCauseNone);
    expect_reg(tb, reg::kRingHead, "RING_HEAD", end);
    expect_no_burst_after(tb, response, what);

    // an abort acted on before the sweep ends takes precedence, so the engine does not halt
    uint32_t status = tb.read_reg(reg::kStatus);
    uint32_t int_status = tb.read_reg(reg::kIntStatus) & 0x3FF;
    bool during = cancel_b && response + 1 <= sweep_end;
    (during ? early : late)++;
    if (during)
      tb.check(status == 0, what + ": STATUS is " + hex(status) + " after an abort during the sweep, expected 0");
    else
      tb.check(status == 0 || status == reg::kStatusHalted, what + ": STATUS is " + hex(status));
    uint32_t want_int = reg::kIntAbortDone | (status & reg::kStatusHalted ? reg::kIntErrorHalt : 0);
    tb.check(int_status == want_int, what + ": INT_STATUS is " + hex(int_status) + ", expected " + hex(want_int));
    if (status & reg::kStatusHalted) {
      expect_reg(tb, reg::kErrCause, "ERR_CAUSE", kCauseOpcode);
      expect_reg(tb, reg::kErrIndex, "ERR_INDEX", failing);
    }

    // the model takes the records the design wrote, then both leave the error
    tb.model.reg_write(reg::kRingTail, swept ? added : cancelled);
    tb.run_model();
    tb.model.reg_write(reg::kRingTail, end);
    tb.model.abort();
    clear_error(tb);
    tb.compare_with_model();
  }
  tb.note(std::to_string(early) + " rounds with the ABORT acted on by the cycle of the last CANCELLED "
          "response, " + std::to_string(late) + " after it");
  tb.check(early > 0 && late > 0, "the rounds did not span the end of the sweep");
}

// ABORT after a completion record failed: once halted, and during the drain that follows
JM_TEST(abort_after_record_error) {
  start_engine(tb, 4);
  tb.axi.log_transfers = true;
  uint64_t cq = tb.model.cq_base();
  for (int round = 0; round < 2; round++) {
    bool in_drain = round == 1;
    uint8_t resp = in_drain ? kDecerr : kSlverr;
    uint8_t cause = in_drain ? kCauseRecordDecerr : kCauseRecordSlverr;
    std::string what = in_drain ? "abort in the drain" : "abort while halted";
    uint32_t first = tb.model.head();
    uint32_t failing = (first + 4) % tb.slots;
    uint64_t source = kSourceBase + 0x100000 * round;
    uint64_t dest = kDestBase + 0x100000 * round;
    tb.mem_random(source, 0x4000);
    // the second store reads what the failing load wrote, so its writes are still open when
    // the record's response comes back
    if (in_drain) steady_memory(tb, 60);
    tb.add_error(cq + 8ull * failing, cq + 8ull * failing + 8, kIdRecord, resp);
    tb.axi.transfers.clear();
    tb.submit({cmd_load_row(0x100, source, 0, 500), cmd_store_row(0x101, dest, 0, 500), cmd_fence(0x102),
               cmd_load_row(0x103, source + 0x1000, 0x1000, 400), cmd_load_row(0x104, source + 0x2000, 0x2000, 300),
               cmd_store_row(0x105, dest + 0x1000, 0x1000, 500), cmd_store_row(0x106, dest + 0x2000, 0x2000, 500),
               cmd_fence(0x107), cmd_load_row(0x108, source + 0x3000, 0x3000, 200),
               cmd_store_row(0x109, dest + 0x3000, 0x3000, 200)});

    if (in_drain) {
      // every write response held from the failed record on, so the drain stays open
      uint64_t start = tb.cycle;
      auto failed_b = [&] {
        for (const Transfer& transfer : tb.axi.transfers)
          if (transfer.kind == Transfer::kB && transfer.id == kIdRecord && transfer.resp != kOkay) return true;
        return false;
      };
      while (!failed_b()) {
        if (tb.cycle - start > 5000) tb.fatal("the record error response was not taken");
        tb.tick();
      }
      tb.axi.cfg.bvalid_rate = 0.0;
      tb.note("record error taken with " + std::to_string(tb.axi.outstanding_writes) + " writes and " +
              std::to_string(tb.axi.outstanding_reads) + " reads outstanding");
      tb.tick(20);
      uint32_t status = tb.read_reg(reg::kStatus);
      tb.check(status == reg::kStatusBusy, "STATUS is " + hex(status) + " in the drain with write responses "
                                           "held, so the case was not driven");
    } else {
      tb.wait_status(reg::kStatusBusy | reg::kStatusHalted, reg::kStatusHalted, budget(4000));
    }
    tb.run_model();
    tb.check(tb.model.halted(), what + ": the model did not halt on the record error");
    if (!in_drain) {
      expect_reg(tb, reg::kErrCause, "ERR_CAUSE", cause);
      expect_reg(tb, reg::kErrIndex, "ERR_INDEX", failing);
    }

    // the record range answers OKAY from here on
    tb.axi.errors.clear();
    tb.model.errors.clear();
    tb.submit({cmd_fence(0x10A), cmd_fence(0x10B), cmd_fence(0x10C)});
    uint32_t tail = tb.model.tail();
    uint64_t response = abort_fixed(tb);
    tb.model.reg_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
    tb.tick(50);
    tb.axi.cfg = AxiMemCfg{};
    tb.wait_status(reg::kStatusBusy | reg::kStatusAborting, 0, budget(1000));
    tb.wait_axi_quiet(1000);
    tb.tick(100);

    expect_reg(tb, reg::kStatus, "STATUS", reg::kStatusHalted);
    expect_reg(tb, reg::kRingHead, "RING_HEAD", tail);
    expect_aborted(tb, failing, tail);
    expect_reg(tb, reg::kErrCause, "ERR_CAUSE", cause);
    expect_reg(tb, reg::kErrIndex, "ERR_INDEX", failing);
    expect_reg(tb, reg::kErrAddrLo, "ERR_ADDR_LO", uint32_t(cq + 8ull * failing));
    expect_reg(tb, reg::kIntStatus, "INT_STATUS", reg::kIntErrorHalt | reg::kIntAbortDone);
    expect_no_burst_after(tb, response, what);
    tb.compare_with_model();

    // nothing that was aborted runs after CLEAR_ERROR
    size_t before = tb.axi.transfers.size();
    clear_error(tb);
    tb.tick(300);
    uint32_t fetches = 0;
    for (size_t i = before; i < tb.axi.transfers.size(); i++) fetches += tb.axi.transfers[i].kind == Transfer::kAr;
    tb.check(fetches == 0, what + ": " + std::to_string(fetches) + " reads after CLEAR_ERROR with the ring empty");
    expect_reg(tb, reg::kRingHead, "RING_HEAD after CLEAR_ERROR", tail);
    tb.compare_with_model();
  }
  tb.submit({cmd_store_row(0x110, kDestBase + 0x800000, 0, 500), cmd_fence(0x111)});
  tb.wait_idle(budget(500));
  tb.compare_with_model();
}

// A matmul failing on operand reads or C writes, the last sequencer command of its ring, may
// write its FAILED record only after its last read beat and write response, and issues no
// burst after it.
JM_TEST(err_mm_record_after_traffic) {
  start_engine(tb, 5);
  tb.axi.log_transfers = true;
  uint32_t line = tb.cfg.line_bytes;
  uint32_t tile = tb.cfg.rows == 64 ? 64 : 32;

  // The second round has a staging region of Need(T_MIN, 1) and a K that keeps A from being
  // resident, so A is read tile by tile while the C of the tiles before is stored.
  struct Round {
    const char* what;
    uint32_t m;
    uint32_t n;
    uint32_t k;
    uint32_t staging_kib;
    uint8_t resp;
  };
  uint32_t r = tb.cfg.rows;
  const Round kRounds[] = {
      {"12 x 16 x 20 E4M3, B rows failing", 12, 16, 20, 0, kDecerr},
      {"A of the last tile failing behind C stores", 3 * tile, 16, 4 * r + 4, r == 64 ? 64u : 8u, kSlverr},
      {"C rows failing among other C writes", 12, 48, 20, 0, kSlverr},
  };
  for (size_t index = 0; index < 3; index++) {
    const Round& round = kRounds[index];
    MmSpace space(tb, round.staging_kib);
    space.mem_next = kSourceBase + 0x100000 * index;
    space.dest_next = kDestBase + 0x100000 * index;
    MmPlan plan = space.plan(mm_shape(kMmAMem | kMmBMem | kMmCMem, kFmtE4m3, kFmtE4m3, round.m, round.n, round.k));
    const MatmulArgs& mm = plan.args;
    if (index == 0) {
      tb.add_error(mm.b_addr + 5ull * mm.b_stride, mm.b_addr + 12ull * mm.b_stride, kIdDmaRead, round.resp);
    } else if (index == 1) {
      uint32_t from = round.m - tile / 2;
      tb.add_error(mm.a_addr + uint64_t(from) * mm.a_stride, mm.a_addr + uint64_t(from + 6) * mm.a_stride,
                   kIdDmaRead, round.resp);
    } else {
      tb.add_error(mm.c_addr, mm.c_addr + 2ull * mm.c_stride, kIdDmaWrite, round.resp);
    }

    // an older load and store beside it, a fence and a younger load behind it
    uint32_t spad = space.spad_take(4 * line);
    uint64_t source = space.mem_take(0x400);
    uint64_t dest = space.dest_take(0x400);
    tb.mem_random(source, 0x400);
    std::vector<Cmd> ring{cmd_load_row(0x200, source, spad, 0x40), cmd_store_row(0x201, dest, spad, 0x30)};
    uint32_t matmul_slot = (tb.model.tail() + 2) % tb.slots;
    ring.push_back(plan.matmul);
    ring.push_back(cmd_fence(0x202));
    ring.push_back(cmd_load_row(0x203, source, spad, 0x200));
    if (index > 0) tb.axi.cfg.bvalid_rate = 0.2;
    size_t watch = tb.watch_record(matmul_slot, {kIdDmaRead, kIdDmaWrite});
    tb.axi.error_events.clear();
    tb.submit(ring);
    tb.wait_idle(budget(plan.work));
    tb.axi.cfg.bvalid_rate = 0.8;
    tb.compare_with_model();
    tb.check(tb.model.halted(), std::string(round.what) + ": the model did not fail the matmul");
    tb.check(!tb.axi.error_events.empty(), std::string(round.what) + ": no error response was given");
    tb.check_record_watch(watch, round.what);
    tb.axi.errors.clear();
    tb.model.errors.clear();
    clear_error(tb);
  }
}

// A load failing decode while an older store and an older matmul wait in their queues behind
// busy engines. The older commands complete, the load fails and the younger ones are cancelled.
JM_TEST(err_decode_behind_queues) {
  start_engine(tb, 5);
  tb.axi.cfg.max_latency = 100;
  tb.axi.log_transfers = true;
  uint32_t r = tb.cfg.rows;
  uint32_t c = tb.cfg.cols;
  MmSpace space(tb);
  MmPlan long_plan = space.plan(mm_shape(0, kFmtInt8, kFmtInt8, 512, c, 4 * r));
  MmPlan queued = space.plan(mm_shape(kMmCMem, kFmtInt8, kFmtUint8, 2 * r, c, 2 * r));
  tb.submit(long_plan.loads + queued.loads);
  tb.wait_idle(budget(long_plan.work));
  tb.compare_with_model();

  uint32_t busy_spad = space.spad_take(0x2000);
  uint64_t busy_source = space.mem_take(0x2000);
  tb.mem_random(busy_source, 0x2000);
  uint32_t first = tb.model.head();
  uint32_t failing = (first + 5) % tb.slots;
  Cmd bad_load = cmd_load_row(0x305, busy_source, tb.cfg.spad_bytes - 64, 200);
  tb.submit({cmd_load_row(0x300, busy_source, busy_spad, 0x2000), long_plan.matmul, long_plan.stores[0],
             queued.matmul, cmd_store_row(0x304, kDestBase + 0x700000, busy_spad, 0x1000), bad_load,
             cmd_fence(0x306), cmd_load_row(0x307, busy_source, busy_spad, 0x100), cmd_signal(0x308, 2, 1)});
  uint64_t fetched = 0;
  uint64_t slot_addr = tb.model.ring_base() + 64ull * failing;
  uint64_t start = tb.cycle;
  while (!fetched) {
    for (const Transfer& transfer : tb.axi.transfers)
      if (transfer.kind == Transfer::kAr && transfer.id == kIdFetch && transfer.addr <= slot_addr &&
          transfer.addr + uint64_t(transfer.len + 1) * tb.cfg.bus_bytes > slot_addr)
        fetched = transfer.cycle + 1;
    if (tb.cycle - start > 5000) tb.fatal("the failing load was not fetched");
    if (!fetched) tb.tick();
  }
  uint64_t c_store = long_plan.c_mem;
  size_t store_watch = tb.axi.watch(c_store, c_store + long_plan.c_bytes);
  tb.wait_idle(budget(long_plan.work + queued.work));
  tb.compare_with_model();

  const AddrWatch& store = tb.axi.watches[store_watch];
  tb.note("failing load fetched by cycle " + std::to_string(fetched) + ", first AW of the queued store in " +
          std::to_string(store.first_aw));
  tb.check(store.write_seen && store.first_aw > fetched,
           "the store of C left its queue before the failing load was fetched, so the case was not driven");
  expect_reg(tb, reg::kErrCause, "ERR_CAUSE", kCauseRange);
  expect_reg(tb, reg::kErrIndex, "ERR_INDEX", failing);
  expect_record(tb, failing, 0x305, kFailed, kCauseRange);
  for (uint32_t i = 0; i < 5; i++) {
    Record record = tb.dut_records((first + i) % tb.slots, 1)[0];
    tb.check(record.status == kDone, "older slot " + std::to_string((first + i) % tb.slots) + " is " +
                                         status_name(record.status) + ", expected DONE");
  }
  for (uint32_t i = 6; i < 9; i++) expect_record(tb, (first + i) % tb.slots, 0, kCancelled, kCauseNone);
  clear_error(tb);
  tb.compare_with_model();
}

// CLEAR_ERROR written while an abort of the halted engine writes its ABORTED records
JM_TEST(clear_during_abort_after_halt) { sweep_clear_during_abort(tb, HaltBy::kOpcode); }

// the same after a halt on a failed completion record
JM_TEST(clear_during_abort_after_record_error) { sweep_clear_during_abort(tb, HaltBy::kRecord); }

// CLEAR_ERROR during an abort whose ABORTED record write then fails. The error of that record
// stands at the end of the abort, and a further CLEAR_ERROR runs the commands from it on.
JM_TEST(clear_then_aborted_record_fails) {
  start_engine(tb, 4);
  steady_memory(tb, 60);
  tb.axi.log_transfers = true;
  struct Round {
    HaltBy by;
    uint8_t halt_resp;
    uint32_t offset;
    uint8_t resp;
    uint32_t clear_delay;
  };
  const Round kRounds[] = {
      {HaltBy::kOpcode, kOkay, 0, kSlverr, 0},
      {HaltBy::kOpcode, kOkay, 3, kDecerr, 8},
      {HaltBy::kRecord, kSlverr, 0, kDecerr, 3},
      {HaltBy::kRecord, kDecerr, 4, kSlverr, 12},
  };
  for (int index = 0; index < 4; index++) {
    const Round& round = kRounds[index];
    std::string what = "round " + std::to_string(index);
    int errors = tb.errors();
    tb.axi.transfers.clear();
    Halt halt = halt_engine(tb, round.by, round.halt_resp, uint16_t(0x2000 + 0x10 * index));
    uint32_t from = tb.model.head();
    uint32_t end = publish_fences(tb, halt);
    uint32_t failing = (from + round.offset) % tb.slots;
    uint64_t record_addr = tb.model.cq_base() + 8ull * failing;
    tb.add_error(record_addr, record_addr + 8, kIdRecord, round.resp);
    uint8_t cause = round.resp == kSlverr ? kCauseRecordSlverr : kCauseRecordDecerr;

    size_t aborted = tb.axi.transfers.size();
    uint64_t response = ctrl_fixed(tb, reg::kCtrlEnable | reg::kCtrlAbort, "ABORT");
    uint32_t status = tb.read_reg(reg::kStatus);
    tb.check(status & reg::kStatusAborting, what + ": STATUS is " + hex(status) + " after the ABORT");
    tb.tick(round.clear_delay);
    ctrl_fixed(tb, reg::kCtrlEnable | reg::kCtrlClearError, "CLEAR_ERROR");
    status = tb.read_reg(reg::kStatus);
    uint64_t status_read = tb.cycle;
    tb.check(status == (reg::kStatusBusy | reg::kStatusAborting),
             what + ": STATUS is " + hex(status) + " right after CLEAR_ERROR, expected 0x5");

    tb.wait_status(reg::kStatusBusy | reg::kStatusAborting, 0, budget(1000));
    tb.wait_axi_quiet(1000);
    const Transfer* failed = find_transfer(tb, aborted, Transfer::kB, kIdRecord, record_addr);
    tb.check(failed && failed->resp == round.resp && failed->cycle > status_read,
             what + ": the failing ABORTED record was not answered after the STATUS read in cycle " +
                 std::to_string(status_read) + ", so the case was not driven");

    expect_aborted(tb, from, failing);
    expect_reg(tb, reg::kStatus, what + ": STATUS after the abort", reg::kStatusHalted);
    expect_reg(tb, reg::kRingHead, what + ": RING_HEAD after the abort", failing);
    expect_reg(tb, reg::kErrCause, what + ": ERR_CAUSE after the abort", cause);
    expect_reg(tb, reg::kErrIndex, what + ": ERR_INDEX after the abort", failing);
    expect_reg(tb, reg::kErrAddrLo, what + ": ERR_ADDR_LO after the abort", uint32_t(record_addr));
    expect_reg(tb, reg::kErrAddrHi, what + ": ERR_ADDR_HI after the abort", uint32_t(record_addr >> 32));
    expect_reg(tb, reg::kIntStatus, what + ": INT_STATUS after the abort",
               reg::kIntErrorHalt | reg::kIntAbortDone);
    expect_no_burst_after(tb, response, what);
    tb.compare_with_model();

    // the record answers OKAY again, and the commands from it on run
    tb.axi.errors.clear();
    tb.model.errors.clear();
    size_t cleared = tb.axi.transfers.size();
    clear_error(tb);
    tb.wait_idle(budget(600));
    expect_first_fetch(tb, cleared, failing, "after the second CLEAR_ERROR");
    for (uint32_t slot = failing; slot != end; slot = (slot + 1) % tb.slots)
      expect_record(tb, slot, slot_tag(tb, halt, slot), kDone, kCauseNone);
    tb.compare_with_model();
    fence_after_abort(tb, halt);
    if (tb.errors() != errors)
      tb.note(what + ": ABORTED record of slot " + std::to_string(failing) + " answered " +
              (round.resp == kSlverr ? "SLVERR" : "DECERR") + ", CLEAR_ERROR " +
              std::to_string(round.clear_delay) + " cycles after the STATUS read");
  }
}

}  // namespace jm
