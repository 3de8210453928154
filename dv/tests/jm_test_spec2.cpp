#include <algorithm>
#include <map>

#include "jm_test_follow.h"

namespace jm {

namespace {

const uint32_t kUndefinedOffset = 0x058;

// loads and stores of short rows, one burst each, so that bursts start in most cycles
std::vector<Cmd> burst_pairs(Tb& tb, uint32_t count, uint64_t source, uint64_t dest) {
  const uint32_t kRows = 256;
  const uint32_t kRowBytes = 16;
  std::vector<Cmd> cmds;
  for (uint32_t i = 0; i < count; i++) {
    uint64_t offset = uint64_t(i) * kRows * 64;
    uint32_t spad = i * kRows * kRowBytes;
    tb.mem_random(source + offset, kRows * 64);
    DmaArgs load = dma_rows(source + offset, spad, kRowBytes, kRows, kRowBytes);
    load.mem_stride1 = 64;
    DmaArgs store = dma_rows(dest + offset, spad, kRowBytes, kRows, kRowBytes);
    store.mem_stride1 = 64;
    cmds.push_back(cmd_load(uint16_t(0x100 + i), load));
    cmds.push_back(cmd_store(uint16_t(0x200 + i), store));
  }
  return cmds;
}

std::vector<Cmd> copy_pairs(Tb& tb, uint32_t count, uint32_t bytes, uint64_t source, uint64_t dest) {
  std::vector<Cmd> cmds;
  for (uint32_t i = 0; i < count; i++) {
    uint32_t spad = i * round_up(bytes, 256);
    tb.mem_random(source + uint64_t(i) * 0x2000, bytes);
    cmds.push_back(cmd_load_row(uint16_t(0x100 + i), source + uint64_t(i) * 0x2000, spad, bytes));
    cmds.push_back(cmd_store_row(uint16_t(0x200 + i), dest + uint64_t(i) * 0x2000 + 8, spad, bytes));
  }
  return cmds;
}

void expect_access(Tb& tb, uint32_t offset, uint32_t value) {
  uint8_t want_resp = tb.model.reg_write(offset, value);
  uint8_t resp = tb.axil_write(offset, value);
  tb.check(resp == want_resp, "AxPROT " + std::to_string(tb.axil_prot) + ": write to " + hex(offset) +
                                  " answered BRESP " + std::to_string(resp) + ", expected " +
                                  std::to_string(want_resp));
  uint32_t data = tb.axil_read(offset, &resp);
  bool defined = tb.model.reg_defined(offset);
  uint32_t want = defined ? tb.model.reg_read(offset) : 0;
  tb.check(resp == (defined ? kOkay : kSlverr) && data == want,
           "AxPROT " + std::to_string(tb.axil_prot) + ": read of " + hex(offset) + " gave RRESP " +
               std::to_string(resp) + " data " + hex(data) + ", expected " + hex(want));
}

// The model takes the accesses in the order the slave accepted them. A read accepted in the
// same cycle as a write may see the register before or after it.
void check_overlap(Tb& tb, const std::vector<AxilRequest>& requests,
                   const std::vector<AxilResult>& results, const std::string& what) {
  std::map<uint64_t, std::vector<size_t>> by_cycle;
  for (size_t i = 0; i < requests.size(); i++) by_cycle[results[i].accepted].push_back(i);
  int errors_before = tb.errors();
  for (const auto& [accepted, group] : by_cycle) {
    std::vector<uint32_t> before(group.size());
    for (size_t j = 0; j < group.size(); j++) before[j] = tb.model.reg_read(requests[group[j]].offset);
    bool group_writes = false;
    for (size_t index : group) {
      const AxilRequest& request = requests[index];
      if (!request.write) continue;
      group_writes = true;
      uint8_t want = tb.model.reg_write(request.offset, request.value, request.strobe);
      tb.check(results[index].resp == want,
               what + ": write " + hex(request.value) + " to " + hex(request.offset) +
                   " answered BRESP " + std::to_string(results[index].resp) + ", expected " +
                   std::to_string(want));
    }
    for (size_t j = 0; j < group.size(); j++) {
      const AxilRequest& request = requests[group[j]];
      if (request.write) continue;
      const AxilResult& result = results[group[j]];
      bool defined = tb.model.reg_defined(request.offset);
      uint32_t after = tb.model.reg_read(request.offset);
      uint32_t want_before = defined ? before[j] : 0;
      uint32_t want_after = defined ? after : 0;
      bool good = result.resp == (defined ? kOkay : kSlverr) &&
                  (result.data == want_before || (group_writes && result.data == want_after));
      tb.check(good, what + ": read of " + hex(request.offset) + " accepted in cycle " +
                         std::to_string(accepted) + " gave RRESP " + std::to_string(result.resp) +
                         " data " + hex(result.data) + ", expected " + hex(want_before));
    }
  }
  if (tb.errors() != errors_before) {
    for (size_t i = 0; i < requests.size(); i++)
      tb.note(std::string(requests[i].write ? "write " : "read ") + hex(requests[i].offset) + " " +
              hex(requests[i].value) + " accepted " + std::to_string(results[i].accepted) +
              " answered " + std::to_string(results[i].response));
  }
}

// accesses accepted before the response of an earlier one
uint32_t accepted_in_flight(const std::vector<AxilResult>& results) {
  uint32_t count = 0;
  for (size_t i = 0; i < results.size(); i++) {
    bool overlaps = false;
    for (size_t j = 0; j < results.size(); j++)
      overlaps |= j != i && results[j].accepted < results[i].accepted &&
                  results[j].response >= results[i].accepted;
    count += overlaps;
  }
  return count;
}

AxilRequest write_request(uint32_t offset, uint32_t value, uint8_t strobe = 0xF) {
  return AxilRequest{true, offset, value, strobe};
}

AxilRequest read_request(uint32_t offset) { return AxilRequest{false, offset}; }

// every AR, and every AW other than a record's, whose VALID came up after the response
uint32_t late_bursts(Tb& tb, uint64_t response, std::string* listing) {
  uint32_t count = 0;
  for (const Transfer& transfer : tb.axi.transfers) {
    bool burst = transfer.kind == Transfer::kAr ||
                 (transfer.kind == Transfer::kAw && transfer.id != kIdRecord);
    if (!burst || transfer.valid_cycle <= response) continue;
    if (count++ < 8)
      *listing += std::string(count > 1 ? ", " : "") +
                  (transfer.kind == Transfer::kAr ? "AR" : "AW") + " id " + hex(transfer.id) + " " +
                  hex(transfer.addr) + " at response + " + std::to_string(transfer.cycle - response);
  }
  return count;
}

uint32_t bursts_between(Tb& tb, uint64_t low, uint64_t high) {
  uint32_t count = 0;
  for (const Transfer& transfer : tb.axi.transfers)
    count += transfer.kind != Transfer::kB && transfer.cycle >= low && transfer.cycle <= high;
  return count;
}

// ABORT written with BREADY held, so the response is the cycle of its handshake
uint64_t write_abort(Tb& tb) {
  tb.axil_write_fixed(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  return tb.cycle - 1;
}

}  // namespace

// AWPROT and ARPROT at every value on register accesses and on a ring
JM_TEST(reg_prot_ignored) {
  for (uint8_t prot = 0; prot < 8; prot++) {
    tb.axil_prot = prot;
    expect_access(tb, reg::kSem0 + 4 * prot, 0x5A000000u | prot << 8 | prot);
    expect_access(tb, reg::kRingBaseLo, 0x12345000u + 0x40u * prot);
    expect_access(tb, reg::kIntEnable, 0x3FFu >> prot);
    expect_access(tb, reg::kRetired, 0xFFFFFFFF);
    expect_access(tb, kUndefinedOffset, prot);
    uint8_t resp = 0;
    uint32_t id = tb.axil_read(reg::kId, &resp);
    tb.check(resp == kOkay && id == 0x4A4D5855,
             "AxPROT " + std::to_string(prot) + ": ID read gave RRESP " + std::to_string(resp) +
                 " data " + hex(id));
  }
  tb.compare_with_model();

  tb.axil_prot = 7;
  start_engine(tb, 4);
  tb.axil_prot = 2;
  tb.submit({cmd_fence(1), cmd_signal(2, 3, 9), cmd_interrupt(3, 5)});
  tb.axil_prot = 5;
  tb.wait_idle(budget(100));
  tb.compare_with_model();
  tb.axil_prot = 0;
  tb.compare_with_model();
}

// several AXI4-Lite accesses in flight, with responses held back
JM_TEST(reg_overlap) {
  const uint32_t kSem5 = reg::kSem0 + 20;
  const uint32_t kSem6 = reg::kSem0 + 24;
  tb.write_reg(reg::kCtrl, reg::kCtrlEnable);

  uint32_t in_flight = 0;
  uint32_t accesses = 0;
  auto run = [&](const std::vector<AxilRequest>& requests, uint32_t hold, uint32_t gap,
                 const std::string& what) {
    auto results = tb.axil_overlap(requests, hold, gap);
    in_flight += accepted_in_flight(results);
    accesses += uint32_t(requests.size());
    check_overlap(tb, requests, results, what);
  };

  run({write_request(kSem5, 0x11111111), write_request(kSem5, 0x22222222), read_request(kSem5),
       read_request(kSem5)},
      30, 0, "two writes and two reads of SEM5");

  // each response is told apart by its code or data
  run({write_request(reg::kRingSize, 3), write_request(kSem6, 0xA5A5A5A5),
       write_request(kUndefinedOffset, 1), write_request(kSem6, 0x0000C3C3, 0x3),
       read_request(kUndefinedOffset), read_request(reg::kId), read_request(kSem6),
       read_request(reg::kConfig1)},
      30, 0, "responses in order");
  tb.write_reg(reg::kCtrl, 0);

  const uint32_t kOffsets[] = {reg::kSem0,      reg::kSem0 + 4,   reg::kSem0 + 8, reg::kIntEnable,
                               reg::kRingBaseLo, reg::kRingTail,  reg::kId,       kUndefinedOffset};
  uint32_t rounds = tb.options.long_run ? 400 : 60;
  for (uint32_t round = 0; round < rounds; round++) {
    std::vector<AxilRequest> requests;
    uint32_t count = tb.random(2, 7);
    for (uint32_t i = 0; i < count; i++) {
      uint32_t offset = kOffsets[tb.random(0, 7)];
      if (tb.random(0, 1))
        requests.push_back(write_request(offset, uint32_t(tb.rng()), uint8_t(tb.random(1, 15))));
      else
        requests.push_back(read_request(offset));
    }
    run(requests, tb.random(0, 20), tb.random(0, 3), "round " + std::to_string(round));
  }
  tb.note(std::to_string(in_flight) + " of " + std::to_string(accesses) +
          " accesses accepted before the response of an earlier one");
  tb.check(in_flight > 0, "no access was accepted while another was in flight");
  tb.compare_with_model();
}

// a load and a store of one row of exactly the scratchpad size
JM_TEST(dma_full_row) {
  steady_memory(tb, 10);
  start_engine(tb, 4);
  uint32_t size = tb.cfg.spad_bytes;
  uint32_t line = tb.cfg.line_bytes;
  tb.mem_random(kSourceBase + 5, size);

  tb.submit({cmd_load_row(1, kSourceBase + 5, 0, size), cmd_store_row(2, kDestBase + 3, 0, size)});
  tb.wait_idle(budget(2 * size / tb.cfg.bus_bytes));
  tb.compare_with_model();

  // one byte more, and the full row a line up
  tb.submit({cmd_signal(5, 0, 1), cmd_load_row(6, kSourceBase, 0, size + 1), cmd_signal(7, 1, 1)});
  tb.wait_idle(budget(100));
  tb.compare_with_model();
  clear_error(tb);
  tb.submit({cmd_store_row(8, kDestBase + 0x400000, line, size), cmd_signal(9, 1, 1)});
  tb.wait_idle(budget(100));
  tb.compare_with_model();
  clear_error(tb);
  tb.compare_with_model();
}

// A store whose rows interleave with the rows of the load before it, without sharing a byte,
// waits for the load's destination, because both are taken by their bounding ranges. Its
// first write address must therefore follow the load's last read beat.
JM_TEST(order_strided_bounding) {
  steady_memory(tb, 300);
  start_engine(tb, 5);
  uint32_t line = tb.cfg.line_bytes;
  tb.mem_random(kSourceBase, 96 * line);
  tb.submit({cmd_load_row(1, kSourceBase, 0, 96 * line)});
  tb.wait_idle(budget(96 * line));
  tb.compare_with_model();

  struct Case {
    const char* what;
    DmaArgs load;
    DmaArgs store;
    bool interleaved;
  };
  std::vector<Case> cases;
  DmaArgs even = dma_rows(0, 0, line, 16, 2 * line);
  DmaArgs odd = dma_rows(0, line, line, 16, 2 * line);
  cases.push_back({"one dimension, odd lines behind even lines", even, odd, true});
  DmaArgs pairs_low = dma_rows(0, 0, line, 2, line);
  pairs_low.count2 = 8;
  pairs_low.mem_stride2 = 2 * line;
  pairs_low.spad_stride2 = 4 * line;
  DmaArgs pairs_high = pairs_low;
  pairs_high.spad_addr = 2 * line;
  cases.push_back({"two dimensions, line pairs behind line pairs", pairs_low, pairs_high, true});
  DmaArgs apart = odd;
  apart.spad_addr = 49 * line;
  cases.push_back({"bounding ranges apart", even, apart, false});

  for (size_t i = 0; i < cases.size(); i++) {
    Case c = cases[i];
    uint64_t source = kSourceBase + 0x100000 * (i + 1);
    uint64_t dest = kDestBase + 0x100000 * (i + 1);
    c.load.mem_addr = source;
    c.store.mem_addr = dest;
    tb.mem_random(source, 32 * line);
    size_t load_watch = tb.axi.watch(source, source + 32 * line);
    size_t store_watch = tb.axi.watch(dest, dest + 32 * line);
    tb.submit({cmd_load(uint16_t(0x10 + i), c.load), cmd_store(uint16_t(0x20 + i), c.store)});
    tb.wait_idle(budget(2000));
    tb.compare_with_model();

    const AddrWatch& load = tb.axi.watches[load_watch];
    const AddrWatch& store = tb.axi.watches[store_watch];
    tb.check(load.read_seen && store.write_seen, std::string(c.what) + ": bursts not seen");
    tb.note(std::string(c.what) + ": load reads " + std::to_string(load.first_ar) + " to " +
            std::to_string(load.last_r) + ", first store write address " +
            std::to_string(store.first_aw));
    if (c.interleaved)
      tb.check(store.first_aw > load.last_r,
               std::string(c.what) + ": the store wrote in cycle " + std::to_string(store.first_aw) +
                   ", before the load's last read beat in cycle " + std::to_string(load.last_r));
  }
}

// no burst other than a record write comes up after the cycle of ABORT's response
JM_TEST(abort_acted_cycle) {
  steady_memory(tb, 20);
  start_engine(tb, 6);
  tb.axi.log_transfers = true;
  for (int round = 0; round < 3; round++) {
    uint32_t first = tb.model.head();
    auto cmds = burst_pairs(tb, 6, kSourceBase + 0x100000 * round, kDestBase + 0x100000 * round);
    tb.submit(cmds);
    tb.tick(tb.random(100, 1200));
    tb.axi.transfers.clear();
    uint64_t write_start = tb.cycle;
    tb.tick(100);
    uint64_t response = write_abort(tb);
    tb.wait_status(reg::kStatusBusy | reg::kStatusAborting, 0, budget(20000));
    std::string late_listing;
    uint32_t late = late_bursts(tb, response, &late_listing);
    uint32_t before = bursts_between(tb, write_start, write_start + 99);
    tb.note("round " + std::to_string(round) + ": " + std::to_string(before) +
            " bursts in the 100 cycles before the ABORT write, " +
            std::to_string(bursts_between(tb, write_start + 100, response + 1)) +
            " from the write to the cycle after its response");
    tb.check(before > 0, "no burst in the 100 cycles before the ABORT write, so the round checks nothing");
    tb.check(late == 0, std::to_string(late) + " bursts came up after the cycle of ABORT's response (cycle " +
                            std::to_string(response) + "): " + late_listing);
    follow_records(tb, first, uint32_t(cmds.size()), false);
    tb.compare_with_model();
    tb.write_reg(reg::kIntStatus, 0x3FF);
  }

  // ACTIVE stops once the abort has been acted upon
  uint32_t line = tb.cfg.line_bytes;
  MatmulArgs mm;
  mm.m = 512;
  mm.n = tb.cfg.cols;
  mm.k = 8 * tb.cfg.rows;
  place_operands(mm, 0, line, mm.k, mm.n, 4 * mm.n);
  uint32_t ab_bytes = uint32_t(mm.c_addr);
  tb.mem_random(kSourceBase, ab_bytes);
  tb.submit({cmd_load_row(1, kSourceBase, 0, ab_bytes)});
  tb.wait_idle(budget(ab_bytes));
  uint32_t first = tb.model.head();
  tb.submit({cmd_matmul(2, mm)});
  tb.tick(mm.m * 2);
  uint64_t response = write_abort(tb);
  tb.tick(response + 8 - tb.cycle);
  uint64_t active = tb.read_counter(reg::kActiveLo);
  tb.wait_status(reg::kStatusBusy | reg::kStatusAborting, 0, budget(20000));
  uint64_t active_after = tb.read_counter(reg::kActiveLo);
  tb.note("ACTIVE " + std::to_string(active) + " eight cycles after ABORT's response");
  tb.check(active > 0 && active_after == active,
           "ACTIVE went from " + std::to_string(active) + " eight cycles after ABORT's response to " +
               std::to_string(active_after) + " once the abort completed");
  follow_records(tb, first, 1, false);
  tb.compare_with_model();
}

// ABORT, idle, then rst_n alone while the memory keeps running at random timing
JM_TEST(reset_engine_alone) {
  start_engine(tb, 6);
  tb.axi.cfg.max_latency = 200;
  uint32_t kept = tb.cfg.spad_bytes / 2;
  tb.mem_random(kSourceBase + 0x800000, 4000);
  tb.submit({cmd_load_row(1, kSourceBase + 0x800000, kept, 4000)});
  tb.wait_idle(budget(4000));
  tb.compare_with_model();

  uint32_t first = tb.model.head();
  auto cmds = copy_pairs(tb, 12, 3000, kSourceBase, kDestBase);
  tb.submit(cmds);
  tb.tick(tb.random(300, 1500));
  tb.axil_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  tb.wait_status(reg::kStatusBusy | reg::kStatusAborting, 0, budget(20000));
  follow_records(tb, first, uint32_t(cmds.size()), false);
  tb.compare_with_model();
  tb.check(tb.axi.outstanding_reads == 0 && tb.axi.outstanding_writes == 0,
           "bursts outstanding with BUSY and ABORTING 0");

  // nothing was in progress, so the scratchpad stays as the model has it
  std::vector<uint8_t> undefined = tb.model.spad_undefined;
  tb.reset_engine_alone(tb.random(1, 6));
  tb.model.spad_undefined = undefined;
  tb.ring_log.clear();
  tb.compare_with_model();

  start_engine(tb, 5, kRingBase + 0x10000, kCqBase + 0x10000);
  tb.submit(copy_pairs(tb, 3, 900, kSourceBase + 0x400000, kDestBase + 0x400000) +
            std::vector<Cmd>{cmd_store_row(0x300, kDestBase + 0x600000, kept, 4000)});
  tb.wait_idle(budget(6000));
  tb.compare_with_model();
}

}  // namespace jm
