#include <algorithm>

#include "jm_model_fp.h"
#include "jm_test_mm.h"
#include "jm_test_pp.h"

namespace jm {

namespace {

// rows of one INT8 matmul in the tile order of the specification, K of at most 8 passes
struct MatmulRows {
  uint64_t total = 0;
  uint64_t last_tile = 0;
  uint64_t passes = 0;
};

MatmulRows matmul_rows(const Tb& tb, const MatmulArgs& args) {
  MatmulRows rows;
  rows.passes = (args.k + tb.cfg.rows - 1) / tb.cfg.rows;
  uint64_t n_tiles = (args.n + tb.cfg.cols - 1) / tb.cfg.cols;
  rows.total = uint64_t(args.batch) * args.m * rows.passes * n_tiles;
  uint64_t rest = args.m % 512;
  rows.last_tile = rest ? rest : std::min<uint64_t>(args.m, 512);
  return rows;
}

// a load of fresh data into the range of an earlier load
Cmd reload(MmSpace& space, const Cmd& load) {
  uint32_t bytes = uint32_t(cmd_field(load, 4, 4));
  uint64_t source = space.mem_take(bytes);
  space.tb.mem_random(source, bytes);
  return cmd_load_row(space.tag++, source, uint32_t(cmd_field(load, 16, 4)), bytes);
}

struct ActiveSample {
  uint64_t start;
  uint64_t end;
  uint64_t rows;
};

struct ReleaseRun {
  uint64_t first_ar = 0;
  uint64_t last_r = 0;
  uint64_t record_aw = 0;
  uint64_t active_before = 0;
  uint64_t active_after = 0;
};

// The matmul at ring[0] and a load behind it whose reads are watched. ACTIVE is read back to
// back until the load's first AR, and once more after it, so the count at the AR lies between
// the last sample that ended before it and the first that started after it.
ReleaseRun run_release(Tb& tb, const std::vector<Cmd>& ring, const Cmd& load, uint64_t work) {
  uint64_t source = cmd_field(load, 8, 8);
  uint64_t bytes = cmd_field(load, 4, 4);
  uint32_t matmul_slot = tb.model.tail();
  uint64_t record = tb.model.cq_base() + 8ull * matmul_slot;
  tb.axi.watches.clear();
  size_t reads = tb.axi.watch(source, source + bytes);
  size_t record_writes = tb.axi.watch(record, record + 8);

  uint64_t base = tb.read_counter(reg::kActiveLo);
  tb.model.full_matmul = true;
  tb.submit(ring);
  std::vector<ActiveSample> samples;
  uint64_t start = tb.cycle;
  for (;;) {
    bool seen = tb.axi.watches[reads].read_seen;
    ActiveSample sample{tb.cycle, 0, 0};
    sample.rows = tb.read_counter(reg::kActiveLo) - base;
    sample.end = tb.cycle;
    samples.push_back(sample);
    if (seen) break;
    if (tb.cycle - start > budget(work)) tb.fatal("the load behind the matmul issued no read");
  }
  mm_wait(tb, budget(work) + 400 * tb.axi.cfg.max_latency);
  tb.compare_with_model();

  ReleaseRun run;
  const AddrWatch& load_watch = tb.axi.watches[reads];
  const AddrWatch& record_watch = tb.axi.watches[record_writes];
  run.first_ar = load_watch.first_ar - start;
  run.last_r = load_watch.last_r - start;
  run.record_aw = record_watch.write_seen ? record_watch.first_aw - start : 0;
  tb.check(record_watch.write_seen, "no completion record write of the matmul was seen");
  for (const ActiveSample& sample : samples) {
    if (sample.end < load_watch.first_ar) run.active_before = sample.rows;
  }
  run.active_after = samples.back().rows;
  return run;
}

std::string release_text(const ReleaseRun& run, const MatmulRows& rows) {
  return "first load AR at cycle " + std::to_string(run.first_ar) + " with ACTIVE from " +
         std::to_string(run.active_before) + " to " + std::to_string(run.active_after) + " of " +
         std::to_string(rows.total) + " rows, last load beat at " + std::to_string(run.last_r) +
         ", matmul record AW at " + std::to_string(run.record_aw);
}

// rows launched before the last weight tile can start to load, which goes into the bank that
// the third pass from the end used
uint64_t b_release_rows(const MatmulRows& rows) { return rows.total - 2 * rows.last_tile; }

// A matmul of two M tiles and four passes with its operands in the scratchpad, and a slow load
// into A or B queued right behind it. The load must issue its first read before the matmul's
// completion record and not before the release point of its range, and C must be the product
// of the old operand.
void release_behind(Tb& tb, int operand) {
  start_engine(tb);
  MmSpace space(tb);
  uint32_t r = tb.cfg.rows;
  uint32_t c = tb.cfg.cols;
  for (uint32_t m : {512u + 256u, 600u}) {
    space.rewind();
    fast_memory(tb);
    MmPlan plan = space.plan(mm_shape(0, kFmtInt8, kFmtInt8, m, c, 4 * r));
    mm_run(tb, plan.loads, plan.work);
    MatmulRows rows = matmul_rows(tb, plan.args);
    uint64_t release = operand == 0 ? rows.total : b_release_rows(rows);

    slow_reads(tb);
    Cmd load = reload(space, plan.loads[operand]);
    std::vector<Cmd> ring = {plan.matmul, load};
    ReleaseRun run = run_release(tb, ring + plan.stores, load, plan.work);
    std::string what = std::string(operand == 0 ? "load into A" : "load into B") + " behind M = " +
                       std::to_string(m) + ": ";
    tb.note(what + release_text(run, rows));
    tb.check(run.active_after >= release,
             what + "first read before the release point, ACTIVE at most " +
                 std::to_string(run.active_after) + " of " + std::to_string(release) + " rows");
    tb.check(run.first_ar < run.record_aw,
             what + "first read at cycle " + std::to_string(run.first_ar) +
                 ", not before the matmul's completion record at " + std::to_string(run.record_aw));
  }
}

}  // namespace

JM_TEST(order_release_a) { release_behind(tb, 0); }
JM_TEST(order_release_b) { release_behind(tb, 1); }

// Ranges held through the drain. Behind a matmul with channel scale and bias come a load into B
// while passes remain, a load into the vectors, a post-process and a store of C, all on fast
// memory, so that an early start would change a result. C is filled with other data first. The
// vector load goes ahead of the store because loads and stores share one queue.
JM_TEST(order_release_held) {
  start_engine(tb);
  fast_memory(tb);
  MmSpace space(tb);
  uint32_t r = tb.cfg.rows;
  uint32_t c = tb.cfg.cols;
  uint32_t line = tb.cfg.line_bytes;
  for (uint32_t m : {600u, 256u}) {
    space.rewind();
    MmShape shape = mm_shape(0, kFmtInt8, kFmtInt8, m, 2 * c, 4 * r);
    shape.output = kOutFp32 | kOutputScale | kOutputBias;
    MmPlan plan = space.plan(shape);
    MatmulArgs& args = plan.args;

    // scales near 2^-16 and biases of 1/8 to 1/2
    uint32_t vector_bytes = round_up(4 * args.n, line);
    args.vec_addr = space.spad_take(2 * vector_bytes);
    std::vector<uint32_t> values(2 * vector_bytes / 4);
    for (uint32_t i = 0; i < args.n; i++) {
      values[i] = 0x37800000u + tb.random(0, 0x7FFFFF);
      values[vector_bytes / 4 + i] = tb.random(0, 1) << 31 | (0x3E000000u + tb.random(0, 0xFFFFFF));
    }
    std::vector<uint8_t> vector_data = words(values);
    uint64_t vector_source = space.mem_take(vector_data.size());
    tb.mem_write(vector_source, vector_data.data(), vector_data.size());
    Cmd vector_load =
        cmd_load_row(space.tag++, vector_source, args.vec_addr, uint32_t(vector_data.size()));

    uint64_t c_fill = space.mem_take(plan.c_bytes);
    tb.mem_random(c_fill, plan.c_bytes);
    Cmd c_load = cmd_load_row(space.tag++, c_fill, uint32_t(args.c_addr), uint32_t(plan.c_bytes));
    mm_run(tb, plan.loads + std::vector<Cmd>{vector_load, c_load}, plan.work);

    PostArgs post;
    post.in_fmt = kKindFp32;
    post.out_fmt = kOutFp32;
    post.function = 2;
    post.rows = args.m;
    post.cols = args.n;
    post.src = uint32_t(args.c_addr);
    post.src_stride = args.c_stride;
    post.dst_stride = args.c_stride;
    post.dst = space.spad_take(post.rows * post.dst_stride);
    uint32_t post_bytes = post.rows * post.dst_stride;

    Cmd matmul = cmd_matmul(space.tag++, args);
    Cmd b_load = reload(space, plan.loads[1]);
    Cmd vector_reload = reload(space, vector_load);
    std::vector<Cmd> ring = {matmul, b_load, vector_reload, cmd_post_full(space.tag++, post)};
    ring = ring + plan.stores;
    ring.push_back(cmd_store_row(space.tag++, space.dest_take(post_bytes), post.dst, post_bytes));
    uint64_t work = plan.work + post.rows * post.cols / tb.cfg.lanes;
    ReleaseRun run = run_release(tb, ring, b_load, work);

    MatmulRows rows = matmul_rows(tb, args);
    uint64_t release = b_release_rows(rows);
    tb.note("load into B behind M = " + std::to_string(m) + ": " + release_text(run, rows));
    tb.check(run.active_after >= release,
             "load into B read before the last weight tile could load, ACTIVE at most " +
                 std::to_string(run.active_after) + " of " + std::to_string(release) + " rows");
  }
}

}  // namespace jm
