#include <algorithm>
#include <string>

#include "jm_test_mm.h"
#include "jm_test_pp.h"

namespace jm {

namespace {

// The window runs from the first DMA W beat to the last, so the start-up before the first
// burst and the B response of the last are outside it. A design that keeps W busy reaches
// exactly 1.000. The pass figure of 1.01 leaves about three cycles of a 300-beat store for a
// refill after the first short bursts.
constexpr double kStoreCyclesPerBeat = 1.01;
constexpr uint32_t kStoreRows = 100;

struct StoreShape {
  uint32_t lines;
  uint32_t mem_stride;
};

uint64_t store_beats(const Tb& tb, const DmaArgs& store) {
  uint64_t beats = 0;
  uint32_t bus = tb.cfg.bus_bytes;
  for (uint32_t row = 0; row < store.count1; row++) {
    uint64_t addr = store.mem_addr + uint64_t(row) * store.mem_stride1;
    beats += (addr + store.row_bytes - 1) / bus - addr / bus + 1;
  }
  return beats;
}

// Stores 100 rows of whole lines, packed in the scratchpad from 0, to memory rows
// mem_stride apart. B comes 8 cycles after the last W beat of a burst, so the shortest average
// burst for the full rate, (8 + 8) / 31 beats, is below one. Returns cycles per W beat, checked
// against the pass figure, with the memory image checked against the model.
double store_rate(Tb& tb, MmSpace& space, const StoreShape& shape) {
  uint32_t row_bytes = shape.lines * tb.cfg.line_bytes;
  uint32_t bytes = kStoreRows * row_bytes;
  steady_memory(tb, 8);
  space.rewind();
  uint32_t spad = space.spad_take(bytes);
  uint64_t source = space.mem_take(bytes);
  tb.mem_random(source, bytes);
  mm_run(tb, {cmd_load_row(space.tag++, source, spad, bytes)}, bytes / tb.cfg.bus_bytes);

  DmaArgs store = dma_rows(0, spad, row_bytes, kStoreRows, row_bytes);
  store.mem_stride1 = shape.mem_stride;
  store.mem_addr = space.dest_take(dma_mem_extent(store));
  uint64_t expected = store_beats(tb, store);
  clear_traffic(tb);
  mm_run(tb, {cmd_store(space.tag++, store)}, expected);

  const IdWriteTraffic& dma = tb.axi.write_traffic[kIdDmaWrite];
  uint64_t window = dma.last_w - dma.first_w + 1;
  double per_beat = dma.beats ? double(window) / double(dma.beats) : 0.0;
  std::string what = "store of " + std::to_string(kStoreRows) + " rows of " +
                     std::to_string(shape.lines) + " lines at memory stride " +
                     std::to_string(shape.mem_stride);
  tb.note("RATE " + what + ": " + std::to_string(dma.beats) + " W beats in " +
          std::to_string(window) + " cycles, " + ratio(per_beat) + " cycles per beat (" +
          ratio(beat_rate(dma.beats, dma.first_aw, dma.last_w)) +
          " beats per cycle from the first AW)");
  tb.check(dma.beats == expected, what + ": " + std::to_string(dma.beats) +
                                      " W beats, expected " + std::to_string(expected));
  tb.check(dma.beats && per_beat <= kStoreCyclesPerBeat,
           what + " at " + ratio(per_beat) + " cycles per W beat, pass figure " +
               ratio(kStoreCyclesPerBeat));
  return per_beat;
}

// The difference of the two CYCLES counts holds no start-up and no record write, so a design
// at one source beat per cycle adds exactly 16 cycles per row. Three cycles in all are allowed
// for a different phase of the two commands against the bank arbitration.
constexpr uint32_t kPpBeatsPerRow = 16;
constexpr uint32_t kPpRows[2] = {24, 48};
constexpr uint32_t kPpSpareCycles = 3;

uint32_t value_bytes(uint8_t kind) { return kind == kKindBf16 ? 2 : 4; }
uint32_t output_bytes(uint8_t out_fmt) { return out_fmt == kOutBf16 ? 2 : 4; }

// Post-processes of 24 and then 48 rows of 16 source beats with packed rows, source at 0 and
// destination at a quarter of the scratchpad plus 0 to banks - 1 lines in steps of step lines.
// Each destination offset is checked on its own, and its result is stored and compared with
// the model.
void pp_format_rate(Tb& tb, uint8_t in_fmt, uint8_t out_fmt, uint32_t step,
                    const std::string& name) {
  start_engine(tb);
  steady_memory(tb, 0);
  MmSpace space(tb);
  uint32_t line = tb.cfg.line_bytes;
  uint32_t banks = tb.cfg.build == 0 ? 16 : 8;
  uint32_t cols = kPpBeatsPerRow * tb.cfg.lanes;
  uint32_t src_stride = cols * value_bytes(in_fmt);
  uint32_t dst_stride = cols * output_bytes(out_fmt);
  uint32_t dst_bytes = kPpRows[1] * dst_stride;

  // random values of magnitude 2^-7 to 2^8, BF16 as the upper half of FP32
  std::vector<uint32_t> values(kPpRows[1] * cols);
  for (auto& value : values) {
    value = tb.random(0, 1) << 31 | tb.random(120, 135) << 23 | tb.random(0, 0x7FFFFF);
    if (in_fmt == kKindBf16) value >>= 16;
  }
  std::vector<uint8_t> data = words(values, value_bytes(in_fmt));
  uint64_t source = space.mem_take(data.size());
  tb.mem_write(source, data.data(), data.size());
  uint32_t src = space.spad_take(uint32_t(data.size()));
  mm_run(tb, {cmd_load_row(space.tag++, source, src, uint32_t(data.size()))},
         data.size() / tb.cfg.bus_bytes);

  double slowest = 0.0;
  double fastest = 0.0;
  for (uint32_t offset = 0; offset < banks; offset += step) {
    uint32_t dst = tb.cfg.spad_bytes / 4 + offset * line;
    uint64_t cycles[2];
    for (int size = 0; size < 2; size++) {
      PostArgs post;
      post.in_fmt = in_fmt;
      post.out_fmt = out_fmt;
      post.rows = kPpRows[size];
      post.cols = cols;
      post.src = src;
      post.dst = dst;
      post.src_stride = src_stride;
      post.dst_stride = dst_stride;
      cycles[size] =
          busy_cycles(tb, {cmd_post_full(space.tag++, post)}, post.rows * kPpBeatsPerRow);
    }
    mm_run(tb, {cmd_store_row(space.tag++, space.dest_take(dst_bytes), dst, dst_bytes)},
           dst_bytes / tb.cfg.bus_bytes);

    uint32_t added_rows = kPpRows[1] - kPpRows[0];
    uint64_t added = cycles[1] > cycles[0] ? cycles[1] - cycles[0] : 0;
    uint64_t allowed = uint64_t(added_rows) * kPpBeatsPerRow + kPpSpareCycles;
    double per_row = double(added) / double(added_rows);
    slowest = offset ? std::max(slowest, per_row) : per_row;
    fastest = offset ? std::min(fastest, per_row) : per_row;
    std::string what = "post-process " + name + ", destination " + hex(dst);
    tb.note("RATE " + what + ": " + std::to_string(cycles[0]) + " and " +
            std::to_string(cycles[1]) + " busy cycles for " + std::to_string(kPpRows[0]) +
            " and " + std::to_string(kPpRows[1]) + " rows, " + ratio(per_row) +
            " cycles per row of " + std::to_string(kPpBeatsPerRow) + " beats");
    tb.check(added > 0 && added <= allowed,
             what + " at " + ratio(per_row) + " cycles per row, " + std::to_string(added) +
                 " cycles for " + std::to_string(added_rows) + " rows, pass figure " +
                 std::to_string(allowed));
  }
  tb.note("RATE post-process " + name + ": " + ratio(fastest) + " to " + ratio(slowest) +
          " cycles per row over " + std::to_string(banks / step) + " destination offsets");
}

}  // namespace

// Rows of two lines at memory stride 303 start at every byte offset, so most rows are
// bursts of three beats on the large build, and a row across a 1 KiB boundary is two.
JM_TEST(dma_store_rate_short_rows) {
  start_engine(tb);
  MmSpace space(tb);
  store_rate(tb, space, {2, 303});
}

JM_TEST(dma_store_rate_row_shapes) {
  start_engine(tb);
  MmSpace space(tb);
  uint32_t line = tb.cfg.line_bytes;
  const StoreShape shapes[] = {
      {3, 3 * line + 37}, {4, 4 * line + 175}, {5, 6 * line + 1}, {6, 6 * line + 111}};
  double slowest = 0.0;
  for (const StoreShape& shape : shapes) slowest = std::max(slowest, store_rate(tb, space, shape));
  tb.note("RATE slowest store " + ratio(slowest) + " cycles per beat");
}

// A widening post-process writes one destination line per source beat on the large build.
JM_TEST(pp_rate_bf16_to_fp32) { pp_format_rate(tb, kKindBf16, kOutFp32, 1, "BF16 to FP32"); }

// four destination offsets only, to keep these short
JM_TEST(pp_rate_fp32_to_fp32) {
  pp_format_rate(tb, kKindFp32, kOutFp32, tb.cfg.build == 0 ? 4 : 2, "FP32 to FP32");
}

JM_TEST(pp_rate_bf16_to_bf16) {
  pp_format_rate(tb, kKindBf16, kOutBf16, tb.cfg.build == 0 ? 4 : 2, "BF16 to BF16");
}

}  // namespace jm
