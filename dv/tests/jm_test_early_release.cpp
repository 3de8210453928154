#include <algorithm>

#include "jm_model_cvt.h"
#include "jm_test_follow.h"
#include "jm_test_mm.h"
#include "jm_test_pp.h"

namespace jm {

namespace {

uint32_t fp32_between(Tb& tb, uint32_t low_exponent, uint32_t high_exponent, bool negative) {
  return uint32_t(negative) << 31 | tb.random(low_exponent, high_exponent) << 23 | tb.random(0, 0x7FFFFF);
}

// a load of fresh random data over the scratchpad range of an earlier load
Cmd load_fresh(MmSpace& space, const Cmd& load) {
  uint32_t bytes = uint32_t(cmd_field(load, 4, 4));
  uint64_t source = space.mem_take(bytes);
  space.tb.mem_random(source, bytes);
  return cmd_load_row(space.tag++, source, uint32_t(cmd_field(load, 16, 4)), bytes);
}

Cmd store_of(MmSpace& space, uint32_t spad_addr, uint32_t bytes) {
  return cmd_store_row(space.tag++, space.dest_take(bytes), spad_addr, bytes);
}

// FP32 rows in memory, loaded to fresh scratchpad; returns the scratchpad address
uint32_t fp32_rows(MmSpace& space, uint32_t rows, uint32_t stride, uint32_t low_exponent,
                   uint32_t high_exponent, std::vector<Cmd>* loads) {
  Tb& tb = space.tb;
  std::vector<uint32_t> values(size_t(rows) * stride / 4);
  for (auto& value : values) value = fp32_between(tb, low_exponent, high_exponent, tb.random(0, 1));
  std::vector<uint8_t> data = words(values);
  uint64_t source = space.mem_take(data.size());
  tb.mem_write(source, data.data(), data.size());
  uint32_t addr = space.spad_take(uint32_t(data.size()));
  loads->push_back(cmd_load_row(space.tag++, source, addr, uint32_t(data.size())));
  return addr;
}

// status of the model's latest record for a ring slot
uint8_t model_status(const Tb& tb, uint32_t slot) {
  for (auto record = tb.model.records.rbegin(); record != tb.model.records.rend(); ++record)
    if (record->slot == slot) return record->status;
  return 0xFF;
}

}  // namespace

// A matmul with channel scale and bias, a load that writes new vectors over its vector lines, and
// a second matmul with the same vec_addr, N tile and A and B into another C. Post-process
// commands around them are sized to keep the post-processor busy from the first matmul's drain
// until well after the second one's first drain. The second C must use the new vectors.
JM_TEST(order_vector_reload) {
  start_engine(tb, 8);
  fast_memory(tb);
  MmSpace space(tb);
  uint32_t r = tb.cfg.rows;
  uint32_t c = tb.cfg.cols;
  uint32_t line = tb.cfg.line_bytes;
  uint32_t lanes = tb.cfg.lanes;
  uint32_t post_cols = 8 * lanes;

  struct Round {
    uint32_t m;
    uint32_t k;
    uint32_t post_rows;
  };
  const Round rounds[] = {{64, r, 128}, {600, 2 * r, 256}, {200, 4 * r, 64}};
  for (const Round& round : rounds) {
    space.rewind();
    MmShape shape = mm_shape(0, kFmtInt8, kFmtInt8, round.m, c, round.k);
    shape.output = kOutFp32 | kOutputScale | kOutputBias;
    MmPlan plan = space.plan(shape);
    MatmulArgs first = plan.args;
    std::vector<Cmd> setup = plan.loads;

    // old scales near 2^-16 with biases of 1/8 to 1/2, new scales near 2^-8 with biases of -2 to -4
    uint32_t vector_bytes = round_up(4 * c, line);
    first.vec_addr = space.spad_take(2 * vector_bytes);
    std::vector<uint32_t> old_values(2 * vector_bytes / 4);
    std::vector<uint32_t> new_values(2 * vector_bytes / 4);
    for (uint32_t n = 0; n < c; n++) {
      old_values[n] = fp32_between(tb, 111, 111, false);
      old_values[vector_bytes / 4 + n] = fp32_between(tb, 124, 125, false);
      new_values[n] = fp32_between(tb, 119, 119, false);
      new_values[vector_bytes / 4 + n] = fp32_between(tb, 128, 128, true);
    }
    std::vector<uint8_t> old_data = words(old_values);
    std::vector<uint8_t> new_data = words(new_values);
    uint64_t old_source = space.mem_take(old_data.size());
    uint64_t new_source = space.mem_take(new_data.size());
    tb.mem_write(old_source, old_data.data(), old_data.size());
    tb.mem_write(new_source, new_data.data(), new_data.size());
    setup.push_back(cmd_load_row(space.tag++, old_source, first.vec_addr, uint32_t(old_data.size())));

    MatmulArgs second = first;
    uint32_t c_bytes = uint32_t(plan.c_bytes);
    second.c_addr = space.spad_take(c_bytes);

    // Post-process beats to cover the drain of the first matmul, the vector load, the first tile
    // of the second matmul and the pipeline three times over. One post-process goes between the
    // first matmul and the vector load and the others behind the second matmul, so that the
    // second matmul is dispatched early rather than behind all of them.
    uint64_t drain_beats = uint64_t(round.m) * ((c + lanes - 1) / lanes);
    uint64_t passes = (round.k + r - 1) / r;
    uint64_t window = drain_beats + std::min<uint64_t>(round.m, 512) * passes + 2000;
    uint64_t post_beats = round.post_rows * (post_cols / lanes);
    uint32_t post_count = uint32_t(std::max<uint64_t>(3 * window / post_beats + 2, 6));
    uint32_t src_stride = 4 * post_cols;
    uint32_t dst_stride = round_up(post_cols, line);
    uint32_t src = fp32_rows(space, round.post_rows, src_stride, 118, 134, &setup);
    uint32_t dst_bytes = post_count * round.post_rows * dst_stride;
    uint32_t dst = space.spad_take(dst_bytes);
    mm_run(tb, setup, plan.work);

    std::vector<Cmd> posts;
    for (uint32_t i = 0; i < post_count; i++) {
      PostArgs post;
      post.out_fmt = kOutE4m3;
      post.rows = round.post_rows;
      post.cols = post_cols;
      post.src = src;
      post.src_stride = src_stride;
      post.dst = dst + i * round.post_rows * dst_stride;
      post.dst_stride = dst_stride;
      posts.push_back(cmd_post_full(space.tag++, post));
    }
    std::vector<Cmd> ring = {cmd_matmul(space.tag++, first), posts[0],
                             cmd_load_row(space.tag++, new_source, first.vec_addr, uint32_t(new_data.size())),
                             cmd_matmul(space.tag++, second)};
    ring = ring + std::vector<Cmd>(posts.begin() + 1, posts.end());
    ring.push_back(plan.stores[0]);
    uint64_t second_c = space.dest_take(c_bytes);
    ring.push_back(cmd_store_row(space.tag++, second_c, uint32_t(second.c_addr), c_bytes));
    ring.push_back(store_of(space, dst, dst_bytes));
    tb.note("M = " + std::to_string(round.m) + ", K = " + std::to_string(round.k) + ", " +
            std::to_string(post_count) + " post-processes of " + std::to_string(post_beats) +
            " beats");
    int errors_before = tb.errors();
    mm_run(tb, ring, 2 * plan.work + post_count * (post_beats + 40));
    if (tb.errors() == errors_before) continue;

    // name the outputs of the second matmul that differ and what the old vectors give there
    uint32_t differ = 0;
    uint32_t stale = 0;
    for (uint32_t m = 0; m < round.m; m++) {
      for (uint32_t n = 0; n < c; n++) {
        uint64_t at = second_c + uint64_t(m) * first.c_stride + 4ull * n;
        uint32_t want = tb.model.mem.read32(at);
        uint32_t got = tb.axi.mem.read32(at);
        if (got == want) continue;
        int64_t sum = 0;
        for (uint32_t k = 0; k < round.k; k++)
          sum += int64_t(int8_t(tb.model.spad[first.a_addr + uint64_t(m) * first.a_stride + k])) *
                 int8_t(tb.model.spad[first.b_addr + uint64_t(k) * first.b_stride + n]);
        OutputStep step;
        step.out_fmt = kOutFp32;
        step.scale = true;
        step.bias = true;
        uint32_t with_old = 0;
        convert_element(uint32_t(sum), kKindInt32, step, old_values[n], old_values[vector_bytes / 4 + n],
                        &with_old);
        stale += got == with_old;
        if (differ++ < 6)
          tb.note("second C (" + std::to_string(m) + ", " + std::to_string(n) + "): sum " +
                  std::to_string(sum) + ", expected " + hex(want) + " with the new vectors, got " +
                  hex(got) + ", the old vectors give " + hex(with_old));
      }
    }
    tb.note(std::to_string(differ) + " of " + std::to_string(round.m * c) +
            " outputs of the second matmul differ, " + std::to_string(stale) +
            " of them equal the result with the old vectors");

    // the next round is judged on its own outputs
    std::vector<uint8_t> expected(c_bytes);
    tb.model.mem.read(second_c, expected.data(), c_bytes);
    tb.axi.mem.write(second_c, expected.data(), c_bytes);
  }
}

// A matmul of two M tiles, a post-process writing over part of its B (or A) with a store of the
// result, and a load into its A (or B). The writers of A and B may start once those ranges are
// released. N = C/4 and twelve passes make the drain of a tile shorter than the compute of the
// next, so the post-processor has room for the writer before the last drain.
//
// With C in the scratchpad, filled with other data, a store of C and a post-process of C follow,
// which must wait for the whole matmul. Memory is fast, so an early start would change a result.
// With C in memory and write responses after 400 cycles, the matmul completes at least 400
// cycles after its last drain, so the writer, which enters its engine before the matmul
// completes, must have its result stored (first AW) before the matmul's record is written.
JM_TEST(order_release_post_writers) {
  start_engine(tb);
  MmSpace space(tb);
  uint32_t r = tb.cfg.rows;
  uint32_t c = tb.cfg.cols;
  uint32_t line = tb.cfg.line_bytes;
  for (int round = 0; round < 4; round++) {
    int post_operand = 1 - (round & 1);
    bool c_mem = round >= 2;
    space.rewind();
    fast_memory(tb);
    MmPlan plan = space.plan(mm_shape(c_mem ? kMmCMem : 0, kFmtInt8, kFmtInt8, 600, c / 4, 12 * r));
    const MatmulArgs& args = plan.args;
    std::vector<Cmd> setup = plan.loads;
    if (!c_mem) {
      uint64_t c_fill = space.mem_take(plan.c_bytes);
      tb.mem_random(c_fill, plan.c_bytes);
      setup.push_back(cmd_load_row(space.tag++, c_fill, uint32_t(args.c_addr), uint32_t(plan.c_bytes)));
    }

    // FP32 values of 1/8 to 256 converted to INT8 over the last rows of A or B
    PostArgs over;
    over.out_fmt = kOutInt8;
    if (post_operand == 1) {
      over.rows = std::min<uint32_t>(64, args.k);
      over.cols = args.n;
      over.dst = uint32_t(args.b_addr + uint64_t(args.k - over.rows) * args.b_stride);
      over.dst_stride = args.b_stride;
    } else {
      over.rows = 8;
      over.cols = args.k;
      over.dst = uint32_t(args.a_addr + uint64_t(args.m - over.rows) * args.a_stride);
      over.dst_stride = args.a_stride;
    }
    over.src_stride = round_up(4 * over.cols, line);
    over.src = fp32_rows(space, over.rows, over.src_stride, 124, 134, &setup);
    uint32_t over_bytes = over.rows * over.dst_stride;
    uint64_t over_copy = space.dest_take(over_bytes);
    std::vector<Cmd> ring = {plan.matmul, cmd_post_full(space.tag++, over),
                             cmd_store_row(space.tag++, over_copy, over.dst, over_bytes),
                             load_fresh(space, plan.loads[1 - post_operand])};
    uint64_t work = 2 * plan.work;
    if (!c_mem) {
      PostArgs of_c;
      of_c.in_fmt = kKindInt32;
      of_c.rows = args.m;
      of_c.cols = args.n;
      of_c.src = uint32_t(args.c_addr);
      of_c.src_stride = args.c_stride;
      of_c.dst_stride = args.c_stride;
      of_c.dst = space.spad_take(of_c.rows * of_c.dst_stride);
      ring = ring + plan.stores;
      ring.push_back(cmd_post_full(space.tag++, of_c));
      ring.push_back(store_of(space, of_c.dst, of_c.rows * of_c.dst_stride));
      work += of_c.rows * of_c.cols / tb.cfg.lanes;
    }
    mm_run(tb, setup, plan.work);

    if (c_mem) {
      tb.axi.cfg.min_latency = 400;
      tb.axi.cfg.max_latency = 400;
      tb.axi.cfg.arready_rate = 1.0;
      tb.axi.cfg.awready_rate = 1.0;
      tb.axi.cfg.wready_rate = 1.0;
      tb.axi.cfg.rvalid_rate = 1.0;
      tb.axi.cfg.bvalid_rate = 1.0;
    }
    uint64_t record = tb.model.cq_base() + 8ull * tb.model.tail();
    tb.axi.watches.clear();
    size_t copy_watch = tb.axi.watch(over_copy, over_copy + over_bytes);
    size_t record_watch = tb.axi.watch(record, record + 8);
    uint64_t start = tb.cycle;
    mm_run(tb, ring, work);
    const AddrWatch& copy = tb.axi.watches[copy_watch];
    const AddrWatch& done = tb.axi.watches[record_watch];
    uint64_t copy_aw = copy.write_seen ? copy.first_aw - start : 0;
    uint64_t record_aw = done.write_seen ? done.first_aw - start : 0;
    std::string what = std::string("post-process over ") + (post_operand ? "B" : "A") + " with C in " +
                       (c_mem ? "memory" : "the scratchpad");
    tb.note(what + ": first write of its stored result at cycle " + std::to_string(copy_aw) +
            ", matmul record AW at " + std::to_string(record_aw));
    if (c_mem)
      tb.check(copy.write_seen && done.write_seen && copy_aw < record_aw,
               what + ": its result was stored from cycle " + std::to_string(copy_aw) +
                   ", not before the matmul's completion record at " + std::to_string(record_aw));
  }
}

namespace {

struct Watched {
  uint64_t load_ar = 0;
  uint64_t record_aw = 0;
  uint64_t error = 0;
};

// cycle of the load's first AR, of the matmul's record AW and of the first error response, each
// relative to start, 0 where it was not seen
Watched watched(Tb& tb, size_t load_watch, size_t record_watch, size_t errors_before, uint64_t start) {
  Watched seen;
  const AddrWatch& load = tb.axi.watches[load_watch];
  const AddrWatch& record = tb.axi.watches[record_watch];
  if (load.read_seen) seen.load_ar = load.first_ar - start;
  if (record.write_seen) seen.record_aw = record.first_aw - start;
  if (tb.axi.error_events.size() > errors_before)
    seen.error = tb.axi.error_events[errors_before].cycle - start;
  return seen;
}

std::string watched_text(const Watched& seen) {
  return "load AR at cycle " + std::to_string(seen.load_ar) + ", matmul record AW at " +
         std::to_string(seen.record_aw) + ", first error response at " + std::to_string(seen.error);
}

}  // namespace

// Error completions around early release. A load into A or B queued right behind a matmul of two
// M tiles gets an error response on its first burst while the matmul still drains: the matmul
// completes, the load fails and the younger store of C is cancelled. In the third round the
// matmul writes C to memory and its last C write gets an error after a load into its A has
// started: the matmul fails and the running load is cancelled. Each round ends with CLEAR_ERROR
// and the work again without the error.
JM_TEST(err_release_load) {
  start_engine(tb);
  MmSpace space(tb);
  uint32_t r = tb.cfg.rows;
  uint32_t c = tb.cfg.cols;
  for (int round = 0; round < 3; round++) {
    space.rewind();
    fast_memory(tb);
    uint8_t flags = round == 2 ? kMmCMem : 0;
    MmPlan plan = space.plan(mm_shape(flags, kFmtInt8, kFmtInt8, 512 + 256, c, 4 * r));
    mm_run(tb, plan.loads, plan.work);

    int operand = round == 1 ? 1 : 0;
    Cmd load = load_fresh(space, plan.loads[operand]);
    uint64_t source = cmd_field(load, 8, 8);
    uint64_t bytes = cmd_field(load, 4, 4);
    uint64_t error_low = 0;
    uint64_t error_high = 0;
    uint8_t id = kIdDmaRead;
    uint8_t resp = round == 1 ? kDecerr : kSlverr;
    if (round < 2) {
      // the first burst only, so the error comes one read latency after the release
      error_low = source;
      error_high = source + std::min<uint64_t>(bytes, 1024);
    } else {
      error_low = plan.c_mem + uint64_t(plan.args.m - 8) * plan.args.c_stride;
      error_high = plan.c_mem + plan.c_bytes;
      id = kIdDmaWrite;
    }
    tb.add_error(error_low, error_high, id, resp);

    slow_reads(tb);
    uint32_t matmul_slot = tb.model.tail();
    uint64_t record = tb.model.cq_base() + 8ull * matmul_slot;
    tb.axi.watches.clear();
    size_t load_watch = tb.axi.watch(source, source + bytes);
    size_t record_watch = tb.axi.watch(record, record + 8);
    size_t errors_before = tb.axi.error_events.size();
    std::vector<Cmd> ring = {plan.matmul, load};
    ring = ring + plan.stores;
    ring.push_back(cmd_signal(space.tag++, 4, 1));
    uint64_t start = tb.cycle;
    mm_run(tb, ring, plan.work + 4 * bytes / tb.cfg.bus_bytes);

    Watched seen = watched(tb, load_watch, record_watch, errors_before, start);
    tb.note("round " + std::to_string(round) + ": " + watched_text(seen));
    tb.check(tb.model.halted(), "the model did not halt on the error");
    uint8_t matmul_status = model_status(tb, matmul_slot);
    uint8_t load_status = model_status(tb, (matmul_slot + 1) % tb.slots);
    if (round < 2) {
      tb.check(matmul_status == kDone && load_status == kFailed,
               "the model did not complete the matmul and fail the load");
      tb.check(seen.load_ar && seen.error && seen.record_aw && seen.error < seen.record_aw,
               "the load's error did not arrive before the matmul's completion record, the case "
               "was not reached");
    } else {
      tb.check(matmul_status == kFailed && load_status == kCancelled,
               "the model did not fail the matmul and cancel the load");
      tb.check(seen.load_ar && seen.error && seen.load_ar < seen.error,
               "the load into A had not started at the matmul's C write error, the case was not reached");
    }

    clear_error(tb);
    fast_memory(tb);
    tb.axi.errors.clear();
    tb.model.errors.clear();
    std::vector<Cmd> again = {cmd_matmul(space.tag++, plan.args), load_fresh(space, plan.loads[operand])};
    if (round == 2)
      again[0].put(28, space.dest_take(plan.c_bytes), 6);
    else
      again.push_back(store_of(space, uint32_t(plan.args.c_addr), uint32_t(plan.c_bytes)));
    mm_run(tb, again, plan.work);
  }
}

// Abort while a load into a released A or B range runs behind its matmul, with a store of C
// queued behind the load. The abort comes at a random point while the load has reads
// outstanding. Nothing may be left outstanding, and the same matmul then runs on fresh data.
JM_TEST(abort_release_load) {
  start_engine(tb);
  MmSpace space(tb);
  uint32_t r = tb.cfg.rows;
  uint32_t c = tb.cfg.cols;
  for (int round = 0; round < 4; round++) {
    space.rewind();
    fast_memory(tb);
    int operand = round & 1;
    MmPlan plan = space.plan(mm_shape(0, kFmtInt8, kFmtInt8, 512 + 256, c, 4 * r));
    mm_run(tb, plan.loads, plan.work);

    slow_reads(tb);
    Cmd load = load_fresh(space, plan.loads[operand]);
    uint64_t source = cmd_field(load, 8, 8);
    uint64_t bytes = cmd_field(load, 4, 4);
    tb.axi.watches.clear();
    size_t load_watch = tb.axi.watch(source, source + bytes);
    std::vector<Cmd> ring = {plan.matmul, load};
    ring = ring + plan.stores;
    uint32_t first = tb.model.head();
    tb.model.full_matmul = true;
    uint64_t active_base = tb.read_counter(reg::kActiveLo);
    tb.submit(ring);

    uint64_t start = tb.cycle;
    while (!tb.axi.watches[load_watch].read_seen) {
      if (tb.cycle - start > budget(plan.work)) tb.fatal("the load behind the matmul issued no read");
      tb.tick();
    }
    // every read takes at least 150 cycles, so the short load into B is still reading
    tb.tick(operand ? tb.random(20, 140) : tb.random(20, 600));
    uint32_t load_reads = tb.axi.reads_in(source, source + bytes);
    uint64_t active = tb.read_counter(reg::kActiveLo) - active_base;
    tb.axil_write(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlAbort);
    tb.note(std::string("abort with the load into ") + (operand ? "B" : "A") + " " +
            std::to_string(tb.cycle - tb.axi.watches[load_watch].first_ar) + " cycles after its first AR, " +
            std::to_string(load_reads) + " of its reads and " + std::to_string(tb.axi.outstanding_writes) +
            " writes outstanding, ACTIVE about " + std::to_string(active));
    tb.check(load_reads > 0, "no read of the load outstanding at the abort, the case was not reached");
    tb.wait_status(reg::kStatusBusy | reg::kStatusAborting, 0, budget(40000));
    tb.check(tb.axi.outstanding_reads == 0 && tb.axi.outstanding_writes == 0,
             "bursts outstanding after the abort completed");
    follow_records(tb, first, uint32_t(ring.size()), false);
    tb.model.abort();
    tb.compare_with_model();
    tb.write_reg(reg::kIntStatus, 0x3FF);

    fast_memory(tb);
    std::vector<Cmd> again = {load_fresh(space, plan.loads[operand]), cmd_matmul(space.tag++, plan.args)};
    mm_run(tb, again + std::vector<Cmd>{store_of(space, uint32_t(plan.args.c_addr), uint32_t(plan.c_bytes))},
           plan.work);
  }
}

}  // namespace jm
