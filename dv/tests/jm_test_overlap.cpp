#include <algorithm>

#include "jm_test_pp.h"

namespace jm {

namespace {

constexpr uint8_t kFunctionTanh = 2;
constexpr uint8_t kFunctionSigmoid = 3;

struct InPlaceCase {
  uint8_t in_fmt;
  uint8_t out_fmt;
  uint8_t flags;
  uint8_t function;
  uint32_t rows;
  uint32_t cols;
  uint32_t pad_lines;
};

uint32_t source_value(Tb& tb, uint8_t in_fmt) {
  switch (in_fmt) {
    case kKindInt32:
      return uint32_t(int32_t(tb.random(0, 4000000)) - 2000000);
    case kKindUint32:
      return tb.random(0, 3000000);
    case kKindBf16:
      return (tb.random(0, 1) << 15) | (tb.random(118, 132) << 7) | tb.random(0, 0x7F);
    default:
      return (tb.random(0, 1) << 31) | (tb.random(118, 132) << 23) | tb.random(0, 0x7FFFFF);
  }
}

uint32_t in_size(uint8_t in_fmt) { return in_fmt == kKindBf16 ? 2 : 4; }

}  // namespace

// Post-processes that write over their own source (same address and stride, output no wider
// than the input), every input format, narrower outputs, every row step, then the same region
// processed again in place by the next command.
JM_TEST(pp_in_place) {
  Flow flow(tb);
  uint32_t line = tb.cfg.line_bytes;
  uint32_t lanes = tb.cfg.lanes;
  const InPlaceCase cases[] = {
      {kKindFp32, kOutFp32, 0, 0, 24, 3 * lanes + 1, 1},
      {kKindFp32, kOutFp32, kPostScale | kPostBias | kPostRowSum, 0, 9, 2 * lanes, 0},
      {kKindFp32, kOutBf16, 0, kFunctionTanh, 12, 4 * lanes + 3, 0},
      {kKindFp32, kOutE4m3, kPostNormalize, 0, 6, 2 * lanes + 1, 1},
      {kKindFp32, kOutE5m2, kPostSubExp | kPostRowMax, 0, 5, lanes + 1, 0},
      {kKindInt32, kOutFp32, kPostRowMax, 0, 10, 3 * lanes, 0},
      {kKindInt32, kOutInt32, 0, 0, 8, 5 * lanes + 2, 0},
      {kKindUint32, kOutInt8, kPostBias, 0, 7, 2 * lanes + 3, 0},
      {kKindBf16, kOutBf16, kPostScale, kFunctionSigmoid, 16, 4 * lanes, 0},
      {kKindBf16, kOutE4m3, kPostRowSum, 0, 3, 6 * lanes + 1, 2},
      {kKindFp32, kOutInt8, kPostScale, 0, 1, 7 * lanes + 2, 0},
  };

  // channel vectors and row values stay apart from every source
  const uint32_t vec = tb.cfg.spad_bytes / 2;
  std::vector<uint32_t> vectors(2 * 256);
  for (uint32_t i = 0; i < 256; i++) {
    vectors[i] = bits_of(float(tb.random(1, 4000)) / 1024.0f);
    vectors[256 + i] = bits_of(float(int(tb.random(0, 2000)) - 1000) / 64.0f);
  }
  flow.load(vec, words(vectors));
  const uint32_t row_values = vec + 4 * uint32_t(vectors.size());
  std::vector<uint32_t> values_per_row(64);
  for (auto& value : values_per_row) value = bits_of(float(tb.random(1, 1000)) / 64.0f);
  flow.load(row_values, words(values_per_row));
  uint32_t red = row_values + 4 * 64;

  uint32_t base = 0;
  for (const InPlaceCase& c : cases) {
    uint32_t row_bytes = c.cols * in_size(c.in_fmt);
    uint32_t stride = round_up(row_bytes, line) + c.pad_lines * line;
    std::vector<uint32_t> source(size_t(c.rows) * c.cols);
    for (auto& value : source) value = source_value(tb, c.in_fmt);
    // a single row runs with strides of zero
    uint32_t cmd_stride = c.rows == 1 ? 0 : stride;
    flow.load(base, words(source, in_size(c.in_fmt)), row_bytes, stride);

    PostArgs a;
    a.flags = c.flags;
    a.in_fmt = c.in_fmt;
    a.out_fmt = c.out_fmt;
    a.function = c.function;
    a.rows = c.rows;
    a.cols = c.cols;
    a.src = base;
    a.dst = base;
    a.src_stride = cmd_stride;
    a.dst_stride = cmd_stride;
    a.row_value = row_values;
    a.red = red;
    a.vec = (c.flags & kPostScale) || !(c.flags & kPostBias) ? vec : vec + 1024;
    flow.add(cmd_post_full(flow.tag(), a), c.rows * c.cols);

    // whole rows with their padding, so bytes past the narrower output are compared too
    flow.store(base, c.rows == 1 ? row_bytes : stride, c.rows, stride);
    if (c.flags & (kPostRowMax | kPostRowSum)) flow.store(red, 4 * c.rows);
    red += round_up(4 * c.rows, line);
    base = round_up(base + c.rows * stride, 1024);
  }

  // one region twice in place, the second command reading what the first wrote
  uint32_t cols = 4 * lanes + 1;
  uint32_t stride = round_up(4 * cols, line);
  uint32_t rows = 20;
  std::vector<uint32_t> source(size_t(rows) * cols);
  for (auto& value : source) value = source_value(tb, kKindFp32);
  flow.load(base, words(source), 4 * cols, stride);
  PostArgs first;
  first.flags = kPostScale | kPostBias;
  first.rows = rows;
  first.cols = cols;
  first.src = base;
  first.dst = base;
  first.src_stride = stride;
  first.dst_stride = stride;
  first.vec = vec;
  flow.add(cmd_post_full(flow.tag(), first), rows * cols);
  PostArgs second = first;
  second.flags = kPostRowMax;
  second.function = kFunctionTanh;
  second.out_fmt = kOutBf16;
  second.red = red;
  flow.add(cmd_post_full(flow.tag(), second), rows * cols);
  flow.store(base, stride, rows, stride);
  flow.store(red, 4 * rows);
  flow.run();
}

namespace {

uint64_t extent(uint32_t row_bytes, uint32_t count1, uint32_t stride1, uint32_t count2,
                uint32_t stride2) {
  return uint64_t(count2 - 1) * stride2 + uint64_t(count1 - 1) * stride1 + row_bytes;
}

}  // namespace

// Loads whose memory rows overlap (mem_stride1 below row_bytes, and zero) and stores whose
// scratchpad rows overlap (spad_stride1 below row_bytes, and zero). Every destination row is
// apart from the others, so every byte is defined. Each store reads the scratchpad written by
// the load before it, and a load into the bounding range of a store's overlapping rows comes
// right behind it, so both orders of the ordering rule are met without a fence. The ring runs
// on random memory timing, then with a slow write path and fast reads, which holds the stores
// while the loads behind them could already run.
JM_TEST(dma_overlap_rows) {
  start_engine(tb);
  uint64_t source = kSourceBase;
  uint64_t dest = kDestBase;
  uint32_t spad = tb.cfg.spad_bytes;
  std::vector<Cmd> ring;
  uint64_t beats = 0;
  uint16_t tag = 1;
  auto fresh_source = [&](uint64_t bytes) {
    uint64_t addr = source + tb.random(0, 63);
    tb.mem_random(addr, bytes);
    source = (addr + bytes + 4095) / 4096 * 4096 + 4096;
    return addr;
  };
  auto fresh_dest = [&](uint64_t bytes) {
    uint64_t addr = dest + tb.random(0, 63);
    dest = (addr + bytes + 4095) / 4096 * 4096 + 4096;
    return addr;
  };
  auto add = [&](const Cmd& cmd, uint64_t bytes, uint32_t rows) {
    ring.push_back(cmd);
    beats += bytes / tb.cfg.bus_bytes + rows + 2;
  };

  for (int phase = 0; phase < 2; phase++) {
    if (phase == 1) {
      tb.axi.cfg = AxiMemCfg{};
      tb.axi.cfg.min_latency = 0;
      tb.axi.cfg.max_latency = 4;
      tb.axi.cfg.arready_rate = 1.0;
      tb.axi.cfg.rvalid_rate = 1.0;
      tb.axi.cfg.awready_rate = 0.3;
      tb.axi.cfg.wready_rate = 0.15;
      tb.axi.cfg.bvalid_rate = 0.5;
    }
    ring.clear();
    beats = 0;

    // fixed cases: memory rows overlapping, repeated, and planes repeated
    DmaArgs load;
    load.row_bytes = 100;
    load.count1 = 6;
    load.mem_stride1 = 37;
    load.spad_addr = 0x1000 + 5;
    load.spad_stride1 = 128;
    load.mem_addr = fresh_source(extent(100, 6, 37, 1, 0));
    add(cmd_load(tag++, load), 6 * 100, 6);

    DmaArgs repeat;
    repeat.row_bytes = 3 * tb.cfg.bus_bytes + 7;
    repeat.count1 = 5;
    repeat.mem_stride1 = 0;
    repeat.spad_addr = 0x2000;
    repeat.spad_stride1 = repeat.row_bytes + 3;
    repeat.mem_addr = fresh_source(repeat.row_bytes);
    add(cmd_load(tag++, repeat), 5 * repeat.row_bytes, 5);

    DmaArgs planes;
    planes.row_bytes = 40;
    planes.count1 = 3;
    planes.count2 = 4;
    planes.mem_stride1 = 13;
    planes.mem_stride2 = 0;
    planes.spad_addr = 0x3000 + 1;
    planes.spad_stride1 = 48;
    planes.spad_stride2 = 160;
    planes.mem_addr = fresh_source(extent(40, 3, 13, 1, 0));
    add(cmd_load(tag++, planes), 12 * 40, 12);

    // stores over the loaded rows: scratchpad rows overlapping, repeated, and planes repeated
    DmaArgs store;
    store.row_bytes = 150;
    store.count1 = 5;
    store.spad_addr = load.spad_addr;
    store.spad_stride1 = 90;
    store.mem_stride1 = 160;
    store.mem_addr = fresh_dest(extent(150, 5, 160, 1, 0));
    add(cmd_store(tag++, store), 5 * 150, 5);

    DmaArgs same_row = store;
    same_row.row_bytes = 2 * repeat.row_bytes + 3;
    same_row.count1 = 4;
    same_row.spad_addr = repeat.spad_addr + 1;
    same_row.spad_stride1 = 0;
    same_row.mem_stride1 = same_row.row_bytes + 9;
    same_row.mem_addr = fresh_dest(extent(same_row.row_bytes, 4, same_row.mem_stride1, 1, 0));
    add(cmd_store(tag++, same_row), 4 * same_row.row_bytes, 4);

    DmaArgs store_planes;
    store_planes.row_bytes = 200;
    store_planes.count1 = 3;
    store_planes.count2 = 3;
    store_planes.spad_addr = planes.spad_addr;
    store_planes.spad_stride1 = 48;
    store_planes.spad_stride2 = 0;
    store_planes.mem_stride1 = 256;
    store_planes.mem_stride2 = 3 * 256 + 17;
    store_planes.mem_addr = fresh_dest(extent(200, 3, 256, 3, store_planes.mem_stride2));
    add(cmd_store(tag++, store_planes), 9 * 200, 9);

    // loads over the bytes that the stores above still have to read
    DmaArgs over = load;
    over.row_bytes = 64;
    over.count1 = 8;
    over.mem_stride1 = 8;
    over.spad_addr = store.spad_addr + 30;
    over.spad_stride1 = 64;
    over.mem_addr = fresh_source(extent(64, 8, 8, 1, 0));
    add(cmd_load(tag++, over), 8 * 64, 8);
    DmaArgs over_repeat = over;
    over_repeat.row_bytes = same_row.row_bytes;
    over_repeat.count1 = 1;
    over_repeat.spad_addr = same_row.spad_addr;
    over_repeat.mem_addr = fresh_source(over_repeat.row_bytes);
    add(cmd_load(tag++, over_repeat), over_repeat.row_bytes, 1);
    DmaArgs after = store;
    after.mem_addr = fresh_dest(extent(150, 5, 160, 1, 0));
    add(cmd_store(tag++, after), 5 * 150, 5);
    DmaArgs after_repeat = same_row;
    after_repeat.mem_addr = fresh_dest(extent(same_row.row_bytes, 4, same_row.mem_stride1, 1, 0));
    add(cmd_store(tag++, after_repeat), 4 * same_row.row_bytes, 4);

    // random pairs, each load overlapping in memory and each store in the scratchpad, half of
    // the stores with a load into the bytes they read right behind them
    uint32_t pairs = tb.options.long_run ? 60 : 16;
    uint32_t region = 0x8000;
    for (uint32_t i = 0; i < pairs; i++) {
      DmaArgs l;
      l.row_bytes = tb.random(2, 3 * tb.cfg.bus_bytes + 40);
      l.count1 = tb.random(2, 6);
      l.count2 = tb.random(1, 3);
      l.mem_stride1 = tb.random(0, 3) == 0 ? 0 : tb.random(1, l.row_bytes - 1);
      l.mem_stride2 = l.count2 > 1 ? tb.random(0, l.count1 * l.row_bytes) : 0;
      l.spad_stride1 = l.row_bytes + tb.random(0, 40);
      l.spad_stride2 = l.count2 > 1 ? l.count1 * l.spad_stride1 + tb.random(0, 40) : 0;
      uint64_t spad_extent = extent(l.row_bytes, l.count1, l.spad_stride1, l.count2, l.spad_stride2);
      if (region + 64 + spad_extent > spad) region = 0x8000;
      l.spad_addr = region + tb.random(0, 63);
      region = round_up(uint32_t(l.spad_addr + spad_extent), 256);
      l.mem_addr =
          fresh_source(extent(l.row_bytes, l.count1, l.mem_stride1, l.count2, l.mem_stride2));
      add(cmd_load(tag++, l), uint64_t(l.count1) * l.count2 * l.row_bytes, l.count1 * l.count2);

      DmaArgs s;
      s.count1 = tb.random(2, 6);
      s.count2 = tb.random(1, 2);
      s.row_bytes = tb.random(2, std::min<uint32_t>(uint32_t(spad_extent), 200));
      s.spad_stride1 = tb.random(0, 3) == 0 ? 0 : tb.random(1, s.row_bytes - 1);
      s.spad_stride2 = s.count2 > 1 ? tb.random(0, s.spad_stride1 + 8) : 0;
      uint64_t read_extent = extent(s.row_bytes, s.count1, s.spad_stride1, s.count2, s.spad_stride2);
      uint32_t slack = spad_extent > read_extent ? uint32_t(spad_extent - read_extent) : 0;
      s.spad_addr = l.spad_addr + tb.random(0, slack);
      if (s.spad_addr + read_extent > spad) s.spad_addr = uint32_t(spad - read_extent);
      s.mem_stride1 = s.row_bytes + tb.random(0, 20);
      s.mem_stride2 = s.count2 > 1 ? s.count1 * s.mem_stride1 + tb.random(0, 20) : 0;
      s.mem_addr = fresh_dest(extent(s.row_bytes, s.count1, s.mem_stride1, s.count2, s.mem_stride2));
      add(cmd_store(tag++, s), uint64_t(s.count1) * s.count2 * s.row_bytes, s.count1 * s.count2);

      if (tb.random(0, 1)) {
        DmaArgs w;
        w.row_bytes = tb.random(1, uint32_t(std::min<uint64_t>(read_extent, 120)));
        w.count1 = tb.random(1, 3);
        w.mem_stride1 = tb.random(0, w.row_bytes);
        w.spad_stride1 = w.row_bytes;
        uint64_t write_extent = uint64_t(w.count1) * w.row_bytes;
        uint32_t room = read_extent > write_extent ? uint32_t(read_extent - write_extent) : 0;
        w.spad_addr = s.spad_addr + tb.random(0, room);
        if (w.spad_addr + write_extent > spad) w.spad_addr = uint32_t(spad - write_extent);
        w.mem_addr = fresh_source(extent(w.row_bytes, w.count1, w.mem_stride1, 1, 0));
        add(cmd_load(tag++, w), write_extent, w.count1);
      }
    }

    for (size_t first = 0; first < ring.size(); first += 32) {
      size_t last = std::min(ring.size(), first + 32);
      tb.submit(std::vector<Cmd>(ring.begin() + first, ring.begin() + last));
      tb.wait_idle(budget(beats) * (phase + 1));
    }
    tb.compare_with_model();
  }
}

}  // namespace jm
