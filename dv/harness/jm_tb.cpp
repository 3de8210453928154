#include "jm_tb.h"

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <fstream>

#include "Vjm_mxu_top.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace jm {

namespace {

constexpr uint32_t kBusBytes = sizeof(Vjm_mxu_top::m_axi_wdata);
constexpr uint64_t kAxilTimeout = 2000;

}  // namespace

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

std::vector<TestEntry>& test_registry() {
  static std::vector<TestEntry> entries;
  return entries;
}

Tb::Tb(int build, uint64_t test_seed, const std::string& test_name, const TestOptions& test_options)
    : cfg(BuildCfg::make(build)),
      options(test_options),
      name(test_name),
      seed(test_seed),
      model(cfg),
      axi(kBusBytes, test_seed * 0x9E3779B97F4A7C15ull + 1),
      rng(test_seed) {
  if (cfg.bus_bytes != kBusBytes)
    throw TestFailure("harness built for " + std::to_string(kBusBytes) +
                      "-byte bus, build expects " + std::to_string(cfg.bus_bytes));
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(int(test_seed & 0x7FFFFFFF));
  context_->fatalOnError(false);
  context_->errorLimit(1000);
  top_ = std::make_unique<Vjm_mxu_top>(context_.get());
  // pulse rst_n once so that the first assertion is an edge the flops see
  top_->clk = 0;
  for (int level : {1, 0, 1}) {
    top_->rst_n = level;
    top_->eval();
    context_->timeInc(1);
  }
}

Tb::~Tb() {
  top_->final();
#if VM_COVERAGE
  if (!options.coverage_file.empty()) context_->coveragep()->write(options.coverage_file);
#endif
}

void Tb::note(const std::string& text) { std::printf("[%s] %s\n", name.c_str(), text.c_str()); }

void Tb::check(bool condition, const std::string& text) {
  if (condition) return;
  errors_++;
  std::printf("[%s] ERROR at cycle %llu: %s\n", name.c_str(), (unsigned long long)cycle,
              text.c_str());
}

void Tb::fatal(const std::string& text) {
  errors_++;
  note(axi.state());
  throw TestFailure("cycle " + std::to_string(cycle) + ": " + text);
}

void Tb::sample_master(AxiMasterOut& out) {
  out.awvalid = top_->m_axi_awvalid;
  out.awid = top_->m_axi_awid;
  out.awaddr = top_->m_axi_awaddr;
  out.awlen = top_->m_axi_awlen;
  out.awsize = top_->m_axi_awsize;
  out.awburst = top_->m_axi_awburst;
  out.awcache = top_->m_axi_awcache;
  out.awprot = top_->m_axi_awprot;
  out.wvalid = top_->m_axi_wvalid;
  for (uint32_t word = 0; word < kBusBytes / 4; word++) {
    uint32_t value = top_->m_axi_wdata[word];
    std::memcpy(&out.wdata[4 * word], &value, 4);
  }
  out.wstrb = uint64_t(top_->m_axi_wstrb);
  out.wlast = top_->m_axi_wlast;
  out.bready = top_->m_axi_bready;
  out.arvalid = top_->m_axi_arvalid;
  out.arid = top_->m_axi_arid;
  out.araddr = top_->m_axi_araddr;
  out.arlen = top_->m_axi_arlen;
  out.arsize = top_->m_axi_arsize;
  out.arburst = top_->m_axi_arburst;
  out.arcache = top_->m_axi_arcache;
  out.arprot = top_->m_axi_arprot;
  out.rready = top_->m_axi_rready;
}

void Tb::drive_master(const AxiMasterIn& in) {
  top_->m_axi_awready = in.awready;
  top_->m_axi_wready = in.wready;
  top_->m_axi_arready = in.arready;
  top_->m_axi_bvalid = in.bvalid;
  top_->m_axi_bid = in.bid;
  top_->m_axi_bresp = in.bresp;
  top_->m_axi_rvalid = in.rvalid;
  top_->m_axi_rid = in.rid;
  top_->m_axi_rresp = in.rresp;
  top_->m_axi_rlast = in.rlast;
  for (uint32_t word = 0; word < kBusBytes / 4; word++) {
    uint32_t value;
    std::memcpy(&value, &in.rdata[4 * word], 4);
    top_->m_axi_rdata[word] = value;
  }
}

void Tb::check_reset_outputs() {
  std::string high;
  auto add = [&](bool value, const char* port) {
    if (value) high += std::string(" ") + port;
  };
  add(top_->s_axil_awready, "s_axil_awready");
  add(top_->s_axil_wready, "s_axil_wready");
  add(top_->s_axil_arready, "s_axil_arready");
  add(top_->s_axil_bvalid, "s_axil_bvalid");
  add(top_->s_axil_rvalid, "s_axil_rvalid");
  add(top_->m_axi_awvalid, "m_axi_awvalid");
  add(top_->m_axi_wvalid, "m_axi_wvalid");
  add(top_->m_axi_arvalid, "m_axi_arvalid");
  add(top_->m_axi_rready, "m_axi_rready");
  add(top_->m_axi_bready, "m_axi_bready");
  add(top_->irq, "irq");
  check(high.empty(), "output high during reset or before the second edge after release:" + high);
}

void Tb::tick(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; n++) {
    top_->clk = 0;
    top_->rst_n = reset_asserted ? 0 : 1;
    top_->s_axil_awvalid = aw_valid_;
    top_->s_axil_awaddr = aw_addr_;
    top_->s_axil_awprot = axil_prot;
    top_->s_axil_wvalid = w_valid_;
    top_->s_axil_wdata = w_data_;
    top_->s_axil_wstrb = w_strb_;
    top_->s_axil_bready = b_ready_;
    top_->s_axil_arvalid = ar_valid_;
    top_->s_axil_araddr = ar_addr_;
    top_->s_axil_arprot = axil_prot;
    top_->s_axil_rready = r_ready_;

    AxiMasterIn in{};
    if (reset_asserted && !memory_runs_in_reset_) {
      // the interconnect port is reset with the engine and forgets its transfers
      axi.reset();
    } else {
      axi.drive(in);
    }
    drive_master(in);
    top_->eval();
    context_->timeInc(5);

    AxiMasterOut out{};
    sample_master(out);
    aw_fire_ = aw_valid_ && top_->s_axil_awready;
    w_fire_ = w_valid_ && top_->s_axil_wready;
    b_fire_ = b_ready_ && top_->s_axil_bvalid;
    ar_fire_ = ar_valid_ && top_->s_axil_arready;
    r_fire_ = r_ready_ && top_->s_axil_rvalid;
    b_resp_ = top_->s_axil_bresp;
    r_resp_ = top_->s_axil_rresp;
    r_data_ = top_->s_axil_rdata;
    // flops that start at a random level see no reset edge before the first clock, so the
    // power-on reset is checked from the first edge on and later resets at once
    if ((reset_asserted && cycle > 0) || (!reset_asserted && cycle < reset_release_cycle_ + 2))
      check_reset_outputs();
    if (!reset_asserted || memory_runs_in_reset_) axi.clock(out, in, cycle);

    top_->clk = 1;
    top_->eval();
    context_->timeInc(5);
    cycle++;

    if (context_->errorCount() > assertion_errors_) {
      errors_ += int(context_->errorCount() - assertion_errors_);
      assertion_errors_ = context_->errorCount();
      if (!options.continue_on_assert) fatal("assertion failure, see the messages above");
    }
    if (context_->gotFinish()) fatal("$finish or $stop in the design");
    if (!axi.violations.empty()) {
      for (const auto& text : axi.violations) std::printf("[%s] AXI: %s\n", name.c_str(), text.c_str());
      fatal("AXI master protocol violation");
    }
  }
}

void Tb::check_small_writes() {
  // completion record writes are single beats that enable exactly their own bytes
  uint64_t cq_low = model.cq_base();
  uint64_t cq_high = cq_low + 8ull * slots;
  for (const auto& write : axi.small_writes) {
    bool record = write.addr >= cq_low && write.addr < cq_high;
    uint32_t bytes = record ? 8 : 4;
    uint64_t want = ((1ull << bytes) - 1) << (write.addr % cfg.bus_bytes);
    check(write.len == 0 && write.first_strobe == want,
          std::string(record ? "record" : "signal") + " write at " + hex(write.addr) + " has " +
              std::to_string(write.len + 1) + " beats and WSTRB " + hex(write.first_strobe) +
              ", expected one beat with " + hex(want));
  }
  axi.small_writes.clear();
}

void Tb::assert_reset() {
  check_small_writes();
  reset_asserted = true;
  aw_valid_ = w_valid_ = ar_valid_ = false;
  b_ready_ = r_ready_ = false;
  top_->rst_n = 0;
  top_->eval();
  model.reset();
}

void Tb::release_reset() {
  reset_asserted = false;
  reset_release_cycle_ = cycle;
}

void Tb::reset(uint64_t cycles) {
  assert_reset();
  tick(cycles);
  release_reset();
  tick(2);
}

void Tb::reset_engine_alone(uint64_t cycles) {
  memory_runs_in_reset_ = true;
  assert_reset();
  tick(cycles);
  release_reset();
  tick(2);
  memory_runs_in_reset_ = false;
}

std::vector<AxilResult> Tb::axil_overlap(const std::vector<AxilRequest>& requests,
                                         uint32_t ready_hold, uint32_t max_gap) {
  std::vector<size_t> writes;
  std::vector<size_t> reads;
  for (size_t i = 0; i < requests.size(); i++) (requests[i].write ? writes : reads).push_back(i);
  std::vector<AxilResult> results(requests.size());
  std::vector<uint64_t> aw_cycle(requests.size());
  std::vector<uint64_t> w_cycle(requests.size());
  size_t next_aw = 0;
  size_t next_w = 0;
  size_t next_ar = 0;
  size_t next_b = 0;
  size_t next_r = 0;
  uint64_t aw_start = cycle + random(0, max_gap);
  uint64_t w_start = cycle + random(0, max_gap);
  uint64_t ar_start = cycle + random(0, max_gap);
  uint64_t ready_start = cycle + ready_hold;
  uint64_t start = cycle;

  while (next_b < writes.size() || next_r < reads.size()) {
    aw_valid_ = next_aw < writes.size() && cycle >= aw_start;
    if (aw_valid_) aw_addr_ = requests[writes[next_aw]].offset;
    w_valid_ = next_w < writes.size() && cycle >= w_start;
    if (w_valid_) {
      w_data_ = requests[writes[next_w]].value;
      w_strb_ = requests[writes[next_w]].strobe;
    }
    ar_valid_ = next_ar < reads.size() && cycle >= ar_start;
    if (ar_valid_) ar_addr_ = requests[reads[next_ar]].offset;
    b_ready_ = cycle >= ready_start && random(0, 3) != 0;
    r_ready_ = cycle >= ready_start && random(0, 3) != 0;

    uint64_t now = cycle;
    size_t writes_before = std::min(next_aw, next_w);
    size_t reads_before = next_ar;
    tick();
    if (aw_fire_) {
      aw_cycle[writes[next_aw++]] = now;
      aw_start = cycle + random(0, max_gap);
    }
    if (w_fire_) {
      w_cycle[writes[next_w++]] = now;
      w_start = cycle + random(0, max_gap);
    }
    if (ar_fire_) {
      results[reads[next_ar++]].accepted = now;
      ar_start = cycle + random(0, max_gap);
    }
    if (b_fire_) {
      if (next_b >= writes_before) {
        check(false, "AXI4-Lite BVALID before AW and W of its write were accepted");
      } else if (next_b < writes.size()) {
        size_t index = writes[next_b++];
        results[index].accepted = std::max(aw_cycle[index], w_cycle[index]);
        results[index].response = now;
        results[index].resp = b_resp_;
      }
    }
    if (r_fire_) {
      if (next_r >= reads_before) {
        check(false, "AXI4-Lite RVALID before its AR was accepted");
      } else {
        size_t index = reads[next_r++];
        results[index].response = now;
        results[index].resp = r_resp_;
        results[index].data = r_data_;
      }
    }
    if (cycle - start > kAxilTimeout * (requests.size() + 1))
      fatal("AXI4-Lite accesses in flight did not complete");
  }
  aw_valid_ = w_valid_ = ar_valid_ = false;
  b_ready_ = r_ready_ = false;
  return results;
}

uint8_t Tb::axil_write(uint32_t offset, uint32_t value, uint8_t strobe) {
  return axil_write_timed(offset, value, strobe, true);
}

uint8_t Tb::axil_write_fixed(uint32_t offset, uint32_t value) {
  return axil_write_timed(offset, value, 0xF, false);
}

// the fixed form draws nothing from the random stream, so tests around it keep their stimulus
uint8_t Tb::axil_write_timed(uint32_t offset, uint32_t value, uint8_t strobe, bool random_timing) {
  aw_addr_ = offset;
  w_data_ = value;
  w_strb_ = strobe;
  uint32_t aw_delay = random_timing ? random(0, 2) : 0;
  uint32_t w_delay = random_timing ? random(0, 2) : 0;
  bool aw_done = false;
  bool w_done = false;
  for (uint64_t n = 0;; n++) {
    aw_valid_ = !aw_done && n >= aw_delay;
    w_valid_ = !w_done && n >= w_delay;
    b_ready_ = !random_timing || random(0, 3) != 0;
    bool both_before = aw_done && w_done;
    tick();
    if (aw_fire_) aw_done = true;
    if (w_fire_) w_done = true;
    if (b_fire_) {
      check(both_before, "AXI4-Lite BVALID before both AW and W were accepted");
      break;
    }
    if (n > kAxilTimeout) fatal("AXI4-Lite write to " + hex(offset) + " did not complete");
  }
  aw_valid_ = w_valid_ = b_ready_ = false;
  return b_resp_;
}

uint32_t Tb::axil_read(uint32_t offset, uint8_t* resp) {
  ar_addr_ = offset;
  uint32_t ar_delay = random(0, 1);
  bool ar_done = false;
  for (uint64_t n = 0;; n++) {
    ar_valid_ = !ar_done && n >= ar_delay;
    r_ready_ = random(0, 3) != 0;
    bool before = ar_done;
    tick();
    if (ar_fire_) ar_done = true;
    if (r_fire_) {
      check(before, "AXI4-Lite RVALID before AR was accepted");
      break;
    }
    if (n > kAxilTimeout) fatal("AXI4-Lite read of " + hex(offset) + " did not complete");
  }
  ar_valid_ = r_ready_ = false;
  if (resp) *resp = r_resp_;
  return r_data_;
}

void Tb::write_reg(uint32_t offset, uint32_t value, uint8_t strobe) {
  uint8_t resp = axil_write(offset, value, strobe);
  uint8_t expected = model.reg_write(offset, value, strobe);
  check(resp == expected, "write " + hex(value) + " to " + hex(offset) + " answered BRESP " +
                              std::to_string(resp) + ", expected " + std::to_string(expected));
}

uint32_t Tb::read_reg(uint32_t offset) {
  uint8_t resp = 0;
  uint32_t value = axil_read(offset, &resp);
  uint8_t expected = model.reg_defined(offset) ? kOkay : kSlverr;
  check(resp == expected, "read of " + hex(offset) + " answered RRESP " + std::to_string(resp) +
                              ", expected " + std::to_string(expected));
  if (offset == reg::kStatus && resp == kOkay && !(value & reg::kStatusAborting)) model.end_abort();
  return value;
}

uint64_t Tb::read_counter(uint32_t low_offset) {
  uint32_t low = read_reg(low_offset);
  uint32_t high = read_reg(low_offset + 4);
  return uint64_t(high) << 32 | low;
}

void Tb::mem_write(uint64_t addr, const void* data, uint64_t bytes) {
  axi.mem.write(addr, data, bytes);
  model.mem.write(addr, data, bytes);
}

void Tb::mem_random(uint64_t addr, uint64_t bytes) {
  std::vector<uint8_t> data(bytes);
  for (auto& byte : data) byte = uint8_t(rng());
  mem_write(addr, data.data(), bytes);
}

void Tb::setup_ring(uint64_t ring_base, uint32_t log2_slots, uint64_t cq_base) {
  write_reg(reg::kRingBaseLo, uint32_t(ring_base));
  write_reg(reg::kRingBaseHi, uint32_t(ring_base >> 32));
  write_reg(reg::kRingSize, log2_slots);
  write_reg(reg::kCqBaseLo, uint32_t(cq_base));
  write_reg(reg::kCqBaseHi, uint32_t(cq_base >> 32));
  slots = 1u << log2_slots;
}

void Tb::put_cmd(uint32_t slot, const Cmd& cmd) {
  mem_write(model.ring_base() + 64ull * slot, cmd.bytes.data(), 64);
  ring_log.push_back("slot " + std::to_string(slot) + ": " + decode_command(cmd.bytes.data()));
}

void Tb::submit(const std::vector<Cmd>& cmds) {
  uint32_t tail = model.tail();
  for (const auto& cmd : cmds) {
    put_cmd(tail, cmd);
    tail = (tail + 1) % slots;
  }
  write_reg(reg::kRingTail, tail);
}

void Tb::enable() { write_reg(reg::kCtrl, reg::kCtrlEnable); }

void Tb::add_error(uint64_t low, uint64_t high, uint8_t id, uint8_t resp) {
  axi.errors.push_back(ErrRange{low, high, resp, id});
  model.errors.push_back(ErrRange{low, high, resp, id});
}

void Tb::wait_status(uint32_t mask, uint32_t value, uint64_t max_cycles) {
  uint64_t start = cycle;
  while ((read_reg(reg::kStatus) & mask) != value) {
    if (cycle - start > max_cycles)
      fatal("STATUS did not reach " + hex(value) + " under mask " + hex(mask) + " within " +
            std::to_string(max_cycles) + " cycles");
    tick(random(5, 40));
  }
}

void Tb::wait_head(uint32_t head, uint64_t max_cycles) {
  uint64_t start = cycle;
  while (read_reg(reg::kRingHead) != head) {
    if (cycle - start > max_cycles)
      fatal("RING_HEAD did not reach " + std::to_string(head) + " within " +
            std::to_string(max_cycles) + " cycles");
    tick(random(5, 40));
  }
}

void Tb::wait_idle(uint64_t max_cycles) {
  run_model();
  uint64_t start = cycle;
  uint32_t want_status = model.reg_read(reg::kStatus);
  for (;;) {
    uint32_t status = read_reg(reg::kStatus);
    uint32_t head = read_reg(reg::kRingHead);
    if (head == model.head() && status == want_status) break;
    if (cycle - start > max_cycles) {
      for (const auto& line : ring_log) note(line);
      fatal("engine not idle within " + std::to_string(max_cycles) + " cycles: STATUS " +
            hex(status) + " (expected " + hex(want_status) + "), RING_HEAD " +
            std::to_string(head) + " (expected " + std::to_string(model.head()) + ")");
    }
    tick(random(10, 60));
  }
}

void Tb::wait_axi_quiet(uint64_t max_cycles) {
  uint64_t start = cycle;
  while (axi.outstanding_reads || axi.outstanding_writes) {
    if (cycle - start > max_cycles) fatal("AXI transfers still outstanding");
    tick();
  }
}

void Tb::run_model() { model.run(); }

std::vector<Record> Tb::dut_records(uint32_t first_slot, uint32_t count) {
  std::vector<Record> records;
  for (uint32_t i = 0; i < count; i++) {
    uint32_t slot = (first_slot + i) % slots;
    uint64_t addr = model.cq_base() + 8ull * slot;
    Record record;
    record.slot = uint16_t(axi.mem.read32(addr));
    record.tag = uint16_t(axi.mem.read32(addr) >> 16);
    record.status = axi.mem.read8(addr + 4);
    record.cause = axi.mem.read8(addr + 5);
    records.push_back(record);
  }
  return records;
}

void Tb::compare_with_model() {
  static const uint32_t kCompared[] = {reg::kCtrl,      reg::kStatus,    reg::kRingHead,
                                       reg::kRingTail,  reg::kRetired,   reg::kErrCause,
                                       reg::kErrIndex,  reg::kIntStatus, reg::kIntEnable};
  static const char* kNames[] = {"CTRL",      "STATUS",    "RING_HEAD",  "RING_TAIL", "RETIRED",
                                 "ERR_CAUSE", "ERR_INDEX", "INT_STATUS", "INT_ENABLE"};
  bool registers_good = true;
  for (size_t i = 0; i < sizeof kCompared / sizeof kCompared[0]; i++) {
    uint32_t got = read_reg(kCompared[i]);
    uint32_t want = model.reg_read(kCompared[i]);
    registers_good &= got == want;
    check(got == want, std::string(kNames[i]) + " is " + hex(got) + ", expected " + hex(want));
  }
  for (uint32_t sem = 0; sem < 16; sem++) {
    uint32_t got = read_reg(reg::kSem0 + 4 * sem);
    uint32_t want = model.reg_read(reg::kSem0 + 4 * sem);
    check(got == want, "SEM" + std::to_string(sem) + " is " + hex(got) + ", expected " + hex(want));
  }

  uint64_t err_addr = uint64_t(read_reg(reg::kErrAddrHi)) << 32 | read_reg(reg::kErrAddrLo);
  if (model.err_addr_known()) {
    check(err_addr == 0, "ERR_ADDR is " + hex(err_addr) + ", expected 0");
  } else {
    bool found = false;
    for (const auto& event : axi.error_events)
      found |= err_addr == event.burst_addr || err_addr == event.beat_addr;
    check(found, "ERR_ADDR " + hex(err_addr) + " is not the address of a burst or beat that "
                 "received an error response");
  }

  uint32_t int_status = read_reg(reg::kIntStatus);
  uint32_t int_enable = read_reg(reg::kIntEnable);
  tick(2);
  check(bool(top_->irq) == ((int_status & int_enable) != 0),
        "irq is " + std::to_string(top_->irq) + " with INT_STATUS " + hex(int_status) +
            " and INT_ENABLE " + hex(int_enable));

  check_small_writes();

  for (const auto& text : model.memory_hazards) check(false, "result depends on command order: " + text);
  model.memory_hazards.clear();

  auto diffs = compare_mem(model.mem, axi.mem, model.mem_undefined, 16);
  for (const auto& diff : diffs)
    check(false, "memory " + hex(diff.addr) + " is " + hex(diff.actual) + ", expected " +
                     hex(diff.expected));
  if (!diffs.empty() || !registers_good) {
    for (const auto& line : ring_log) note(line);
    for (const auto& record : model.records)
      note("expected record slot " + std::to_string(record.slot) + " tag " +
           std::to_string(record.tag) + " " + status_name(record.status) + " " +
           cause_name(record.cause));
  }
}

void Tb::check_records(uint32_t first_slot, uint32_t count) {
  auto records = dut_records(first_slot, count);
  for (const auto& record : records)
    note("record slot " + std::to_string(record.slot) + " tag " + std::to_string(record.tag) + " " +
         status_name(record.status) + " " + cause_name(record.cause));
}

size_t Tb::watch_record(uint32_t slot, std::initializer_list<uint8_t> ids) {
  uint16_t mask = 0;
  for (uint8_t id : ids) mask |= uint16_t(1u << (id & 15));
  return axi.watch_record(model.cq_base() + 8ull * slot, mask);
}

void Tb::check_record_watch(size_t index, const std::string& what, uint64_t until) {
  const RecordWatch& watch = axi.record_watches.at(index);
  if (!watch.seen) {
    check(false, what + ": no record write to " + hex(watch.record_addr) + " was seen");
    return;
  }
  std::string record = "the record AW at " + hex(watch.record_addr) + " (AWVALID from cycle " +
                       std::to_string(watch.record_valid) + ", accepted in " +
                       std::to_string(watch.record_cycle) + ")";
  std::vector<std::string> faults;
  for (const auto& text : watch.open) faults.push_back(record + " came up while " + text);
  for (const Transfer& transfer : watch.late)
    if (transfer.valid_cycle < until)
      faults.push_back(std::string(transfer.kind == Transfer::kAr ? "AR" : "AW") + " id " + hex(transfer.id) +
                       " addr " + hex(transfer.addr) + " accepted in cycle " + std::to_string(transfer.cycle) +
                       ", after " + record);
  for (size_t i = 0; i < faults.size() && i < 8; i++) check(false, what + ": " + faults[i]);
  if (faults.size() > 8)
    check(false, what + ": " + std::to_string(faults.size() - 8) + " more bursts around the record");
}

void Tb::dump(const std::string& file, const void* data, uint64_t bytes) {
  std::ofstream stream(options.out_dir + "/" + file, std::ios::binary);
  stream.write(static_cast<const char*>(data), std::streamsize(bytes));
}

}  // namespace jm
