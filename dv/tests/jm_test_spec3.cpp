#include <algorithm>
#include <string>

#include "jm_test_follow.h"
#include "jm_test_mm.h"
#include "jm_test_pp.h"

namespace jm {

namespace {

// FP32 rows of small integers, so that INT8 conversion is exact
std::vector<uint8_t> small_integers(Tb& tb, uint32_t count) {
  std::vector<uint32_t> values(count);
  for (auto& value : values) value = bits_of(float(int(tb.random(0, 8)) - 4));
  return words(values);
}

void put_rows(Tb& tb, uint64_t addr, const std::vector<uint8_t>& data) {
  tb.mem_write(addr, data.data(), data.size());
}

// ABORT written with BREADY held, so the response is the cycle of its handshake
uint64_t write_abort(Tb& tb) {
  tb.axil_write_fixed(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
  return tb.cycle - 1;
}

// The check of abort_acted_cycle with AR and AW ready at random and in pauses. No AR or AW
// other than a record's may come up after the cycle of ABORT's write response. Bursts that
// were waiting in that cycle stay up unchanged (the memory model checks it) and complete
// before ABORTING clears.
void abort_backpressure(Tb& tb) {
  steady_memory(tb, 20);
  tb.axi.cfg.arready_rate = 0.3;
  tb.axi.cfg.awready_rate = 0.3;
  tb.axi.cfg.pause_channels = kPauseAr | kPauseAw;
  tb.axi.cfg.pause_rate = 0.01;
  tb.axi.cfg.pause_min = 5;
  tb.axi.cfg.pause_max = 40;
  start_engine(tb, 6);
  tb.axi.log_transfers = true;

  const uint32_t kRows = 64;
  const uint32_t kRowBytes = 16;
  uint32_t held_reads = 0;
  uint32_t held_writes = 0;
  for (int round = 0; round < 3; round++) {
    uint32_t first = tb.model.head();
    std::vector<Cmd> cmds;
    for (uint32_t i = 0; i < 4; i++) {
      uint64_t source = kSourceBase + 0x100000 * round + uint64_t(i) * kRows * 64;
      uint64_t dest = kDestBase + 0x100000 * round + uint64_t(i) * kRows * 64;
      uint32_t spad = i * kRows * kRowBytes;
      tb.mem_random(source, kRows * 64);
      DmaArgs load = dma_rows(source, spad, kRowBytes, kRows, kRowBytes);
      load.mem_stride1 = 64;
      DmaArgs store = dma_rows(dest, spad, kRowBytes, kRows, kRowBytes);
      store.mem_stride1 = 64;
      cmds.push_back(cmd_load(uint16_t(0x100 + i), load));
      cmds.push_back(cmd_store(uint16_t(0x200 + i), store));
    }
    tb.submit(cmds);
    tb.tick(tb.random(50, 300));

    // Write ABORT while an AR (rounds 0 and 2) or a store's AW (round 1) waits, with both
    // readies rarely high during the write. The response can wait until every burst granted
    // before the write is shown, and the slow readies keep the last of them waiting across it.
    bool want_write = round == 1;
    uint64_t start = tb.cycle;
    for (;;) {
      const AxiMasterOut& out = tb.axi.last_out();
      bool waiting =
          want_write ? tb.axi.aw_waiting() && out.awid == kIdDmaWrite : tb.axi.ar_waiting();
      if (waiting) break;
      if (tb.cycle - start > 2000) tb.fatal("no burst waited for its ready before the ABORT write");
      tb.tick();
    }
    tb.axi.cfg.arready_rate = 0.05;
    tb.axi.cfg.awready_rate = 0.05;
    tb.axi.transfers.clear();
    uint64_t response = write_abort(tb);
    tb.axi.cfg.arready_rate = 0.3;
    tb.axi.cfg.awready_rate = 0.3;
    tb.wait_status(reg::kStatusBusy | reg::kStatusAborting, 0, budget(20000));
    tb.check(tb.axi.outstanding_reads == 0 && tb.axi.outstanding_writes == 0,
             "ABORTING cleared with " + std::to_string(tb.axi.outstanding_reads) + " reads and " +
                 std::to_string(tb.axi.outstanding_writes) + " writes outstanding");

    uint32_t late = 0;
    std::string listing;
    for (const Transfer& transfer : tb.axi.transfers) {
      bool burst = transfer.kind == Transfer::kAr ||
                   (transfer.kind == Transfer::kAw && transfer.id != kIdRecord);
      if (!burst) continue;
      std::string name = std::string(transfer.kind == Transfer::kAr ? "AR" : "AW") + " id " +
                         hex(transfer.id) + " " + hex(transfer.addr);
      if (transfer.valid_cycle > response) {
        if (late++ < 8)
          listing += (late > 1 ? ", " : "") + name + " up at response + " +
                     std::to_string(transfer.valid_cycle - response);
      } else if (transfer.cycle > response) {
        (transfer.kind == Transfer::kAr ? held_reads : held_writes)++;
        tb.note("round " + std::to_string(round) + ": " + name + " up from response - " +
                std::to_string(response - transfer.valid_cycle) + ", accepted at response + " +
                std::to_string(transfer.cycle - response));
      }
    }
    tb.check(late == 0, std::to_string(late) + " bursts came up after the cycle of ABORT's response " +
                            "(cycle " + std::to_string(response) + "): " + listing);
    follow_records(tb, first, uint32_t(cmds.size()), false);
    tb.compare_with_model();
    tb.write_reg(reg::kIntStatus, 0x3FF);
  }
  tb.note(std::to_string(held_reads) + " reads and " + std::to_string(held_writes) +
          " writes waited across ABORT's response");
  tb.check(held_reads + held_writes > 0,
           "no burst waited across ABORT's response, so the case was not driven");
}

}  // namespace

// Post-processes between loads, stores and matmuls that share their scratchpad ranges, with
// no fence anywhere. Every pair below conflicts, so each runs as if in ring order: a
// post-process reads a load's data and feeds a matmul's A, the matmul writes C over the
// post-process source, a second post-process reads C, and loads overwrite the sources of both.
JM_TEST(order_post_ring) {
  start_engine(tb);
  uint32_t line = tb.cfg.line_bytes;
  uint32_t size = tb.cfg.rows;
  uint32_t fp_stride = round_up(4 * size, line);
  uint32_t byte_stride = round_up(size, line);
  uint32_t source = 0;
  uint32_t a = source + size * fp_stride;
  uint32_t b = a + size * byte_stride;
  uint32_t result = b + size * byte_stride;

  for (int round = 0; round < 2; round++) {
    if (round == 0) fast_memory(tb);
    else slow_reads(tb);
    uint64_t memory = kSourceBase + 0x100000 * round;
    uint64_t dest = kDestBase + 0x100000 * round;
    uint32_t fp_bytes = size * 4 * size;
    put_rows(tb, memory, small_integers(tb, size * size));
    tb.mem_random(memory + fp_bytes, size * size);
    put_rows(tb, memory + 2 * fp_bytes, small_integers(tb, size * size));
    tb.mem_random(memory + 3 * fp_bytes, size * size);

    PostArgs to_int8;
    to_int8.in_fmt = kKindFp32;
    to_int8.out_fmt = kOutInt8;
    to_int8.rows = size;
    to_int8.cols = size;
    to_int8.src = source;
    to_int8.dst = a;
    to_int8.src_stride = fp_stride;
    to_int8.dst_stride = byte_stride;
    PostArgs from_c = to_int8;
    from_c.in_fmt = kKindInt32;
    from_c.out_fmt = kOutFp32;
    from_c.dst = result;
    from_c.dst_stride = fp_stride;

    MatmulArgs mm;
    mm.m = size;
    mm.n = size;
    mm.k = size;
    mm.a_addr = a;
    mm.b_addr = b;
    mm.c_addr = source;
    mm.a_stride = byte_stride;
    mm.b_stride = byte_stride;
    mm.c_stride = fp_stride;

    uint16_t tag = uint16_t(0x100 * (round + 1));
    std::vector<Cmd> ring = {
        cmd_load(tag++, dma_rows(memory, source, 4 * size, size, fp_stride)),
        cmd_load(tag++, dma_rows(memory + fp_bytes, b, size, size, byte_stride)),
        cmd_post_full(tag++, to_int8),
        cmd_matmul(tag++, mm),
        cmd_store(tag++, dma_rows(dest, source, 4 * size, size, fp_stride)),
        cmd_post_full(tag++, from_c),
        cmd_load(tag++, dma_rows(memory + 2 * fp_bytes, source, 4 * size, size, fp_stride)),
        cmd_store(tag++, dma_rows(dest + fp_bytes, result, 4 * size, size, fp_stride)),
        cmd_load(tag++, dma_rows(memory + 3 * fp_bytes, a, size, size, byte_stride)),
        cmd_post_full(tag++, to_int8),
        cmd_store(tag++, dma_rows(dest + 2 * fp_bytes, a, size, size, byte_stride)),
        cmd_store(tag++, dma_rows(dest + 3 * fp_bytes, source, 4 * size, size, fp_stride)),
    };
    run_case(tb, round == 0 ? "fast memory" : "slow reads", ring, budget(20 * size * size));
  }
}

// A matmul whose A read and C write both meet error responses. Either cause may be reported,
// with ERR_ADDR on a burst of that kind, and the model follows the design's choice.
JM_TEST(err_mm_read_and_write) {
  start_engine(tb);
  MmSpace space(tb);
  uint32_t c = tb.cfg.cols;
  uint32_t r = tb.cfg.rows;
  uint32_t m = 512;
  uint32_t reads_first = 0;
  uint32_t writes_first = 0;
  for (int round = 0; round < 3; round++) {
    space.rewind();
    fast_memory(tb);
    MmPlan plan = space.plan(mm_shape(kMmAMem | kMmCMem, kFmtInt8, kFmtInt8, m, c, r));
    mm_run(tb, plan.loads, plan.work);

    // A fails on its first or last rows, C on its first or last
    const MatmulArgs& args = plan.args;
    uint32_t a_row = round == 1 ? 0 : m - 2;
    uint32_t c_row = round == 2 ? m - 2 : 0;
    uint64_t a_low = args.a_addr + uint64_t(a_row) * args.a_stride;
    uint64_t c_low = args.c_addr + uint64_t(c_row) * args.c_stride;
    tb.add_error(a_low, a_low + 2 * args.a_stride, kIdDmaRead, kSlverr);
    tb.add_error(c_low, c_low + 2 * args.c_stride, kIdDmaWrite, kDecerr);
    tb.axi.error_events.clear();

    uint32_t slot = tb.model.tail();
    tb.submit({plan.matmul, cmd_fence(space.tag++), cmd_signal(space.tag++, 2, 1)});
    tb.wait_status(reg::kStatusBusy | reg::kStatusHalted, reg::kStatusHalted, budget(plan.work));
    Record record = tb.dut_records(slot, 1)[0];
    bool read = record.cause == kCauseReadSlverr;
    bool write = record.cause == kCauseWriteDecerr;
    std::string what = "round " + std::to_string(round) + ": ";
    tb.check(record.status == kFailed && (read || write),
             what + "matmul record is " + status_name(record.status) + " " +
                 cause_name(record.cause) + ", expected FAILED READ_SLVERR or WRITE_DECERR");
    if (record.status != kFailed || !(read || write)) tb.fatal("the model cannot follow the design");
    reads_first += read;
    writes_first += write;

    uint64_t err_addr = uint64_t(tb.read_reg(reg::kErrAddrHi)) << 32 | tb.read_reg(reg::kErrAddrLo);
    bool matched = false;
    for (const ErrorEvent& event : tb.axi.error_events)
      matched |= event.id == (read ? kIdDmaRead : kIdDmaWrite) && event.burst_addr == err_addr;
    tb.check(matched, what + "ERR_ADDR " + hex(err_addr) + " is no burst of the reported cause");
    tb.note(what + "A rows from " + std::to_string(a_row) + " and C rows from " +
            std::to_string(c_row) + " fail, design reports " + cause_name(record.cause));

    tb.model.fail_head(record.cause);
    tb.wait_idle(budget(plan.work));
    tb.compare_with_model();
    tb.axi.errors.clear();
    tb.model.errors.clear();
    clear_error(tb);
    tb.compare_with_model();
  }
  tb.note(std::to_string(reads_first) + " rounds reported the read, " + std::to_string(writes_first) +
          " the write");
}

// Fetch errors on one beat of a slot. The FAILED record keeps the tag when the beat with bytes
// 2 and 3 arrived, which on the large build is never the case.
JM_TEST(err_fetch_tag) {
  start_engine(tb, 4);
  uint32_t bus = tb.cfg.bus_bytes;
  struct Case {
    uint32_t slot;
    uint32_t offset;
    uint8_t resp;
  };
  const Case cases[] = {{2, 48, kSlverr}, {5, 16, kDecerr}, {8, 0, kSlverr}, {11, 32, kDecerr}};
  uint16_t tag = 0x7100;
  for (const Case& error : cases) {
    uint64_t beat = kRingBase + 64ull * error.slot + (error.offset & ~(bus - 1));
    tb.add_error(beat, beat + bus, kIdFetch, error.resp);
    std::vector<Cmd> cmds;
    for (uint8_t i = 0; i < 3; i++) cmds.push_back(cmd_signal(tag++, i, 1));
    tb.submit(cmds);
    tb.wait_idle(budget(200));
    tb.compare_with_model();

    bool tag_kept = (error.offset & ~(bus - 1)) != 0;
    Record record = tb.dut_records(error.slot, 1)[0];
    tb.note("slot " + std::to_string(error.slot) + ": " + status_name(record.status) + " " +
            cause_name(record.cause) + " tag " + hex(record.tag) +
            (tag_kept ? "" : ", tag not compared"));
    if (tag_kept)
      tb.check(record.tag == uint16_t(tag - 1),
               "FAILED record of slot " + std::to_string(error.slot) + " has tag " + hex(record.tag) +
                   ", expected " + hex(uint16_t(tag - 1)));
    clear_error(tb);
    tb.compare_with_model();
  }
}

// RING_SIZE writes with bits set above [4:0] answer SLVERR and change neither the size nor the
// pointers. The ring then runs from slot 40 of 256.
JM_TEST(ring_size_high_bits) {
  tb.setup_ring(kRingBase, 8, kCqBase);
  tb.write_reg(reg::kIntEnable, 0x3FF);
  tb.write_reg(reg::kRingHead, 40);
  tb.write_reg(reg::kRingTail, 40);
  struct Write {
    uint32_t value;
    uint8_t strobe;
  };
  const Write writes[] = {{0x24, 0xF},       {0x104, 0xF},       {0x80000004, 0xF},
                          {0x0000FF08, 0xF}, {0x00000100, 0x2}, {0x10000000, 0x8}};
  for (const Write& write : writes) {
    tb.write_reg(reg::kRingSize, write.value, write.strobe);
    uint32_t size = tb.read_reg(reg::kRingSize);
    uint32_t head = tb.read_reg(reg::kRingHead);
    uint32_t tail = tb.read_reg(reg::kRingTail);
    tb.check(size == 8 && head == 40 && tail == 40,
             "after RING_SIZE write " + hex(write.value) + " with WSTRB " + hex(write.strobe) +
                 ": RING_SIZE " + std::to_string(size) + ", RING_HEAD " + std::to_string(head) +
                 ", RING_TAIL " + std::to_string(tail) + ", expected 8, 40 and 40");
  }

  tb.enable();
  tb.submit({cmd_signal(1, 0, 1), cmd_fence(2), cmd_interrupt(3, 1)});
  tb.wait_idle(2000);
  tb.compare_with_model();
}

JM_TEST(abort_acted_cycle_backpressure) { abort_backpressure(tb); }
JM_TEST(abort_acted_cycle_backpressure2) { abort_backpressure(tb); }
JM_TEST(abort_acted_cycle_backpressure3) { abort_backpressure(tb); }

}  // namespace jm
