#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "jm_test_mm.h"
#include "jm_test_pp.h"

namespace jm {

namespace {

// The figure is the difference of two commands of R and 2R rows divided by R, so one lost cycle
// shows as 1/R. The allowance covers the printed rounding only. R is 24 on the large build,
// because a command of 12 rows there can end one cycle early at a placement whose longer
// commands run at 16.000. The small build takes 12 to keep its runs short.
constexpr uint32_t kBeatsPerRow = 16;
constexpr uint32_t kRowsLarge = 24;
constexpr uint32_t kRowsSmall = 12;
constexpr double kRounding = 0.01;
constexpr uint32_t kSourceOffsets[] = {0x0, 0x40, 0x1C0};

struct Placement {
  uint8_t in_fmt;
  uint8_t out_fmt;
  uint32_t src;
  uint32_t dst;
  uint32_t src_stride;
  uint32_t dst_stride;
  uint64_t cycles[2];
  double per_row;
};

uint32_t in_bytes(uint8_t in_fmt) { return in_fmt == kKindBf16 ? 2 : 4; }

std::string in_name(uint8_t in_fmt) {
  static const char* names[] = {"INT32", "UINT32", "FP32", "BF16"};
  return names[in_fmt];
}

std::string out_name(uint8_t out_fmt) {
  static const char* names[] = {"INT32", "FP32", "BF16", "E4M3", "E5M2", "INT8"};
  return names[out_fmt];
}

std::string pair_name(uint8_t in_fmt, uint8_t out_fmt) {
  return in_name(in_fmt) + " to " + out_name(out_fmt);
}

// FP32 of magnitude 2^-7 to 2^8, BF16 as its upper half, integers of up to 2^20
uint32_t source_value(Tb& tb, uint8_t in_fmt) {
  uint32_t fp32 = tb.random(0, 1) << 31 | tb.random(120, 135) << 23 | tb.random(0, 0x7FFFFF);
  switch (in_fmt) {
    case kKindFp32:
      return fp32;
    case kKindBf16:
      return fp32 >> 16;
    case kKindInt32:
      return uint32_t(int32_t(tb.random(0, 1 << 21)) - (1 << 20));
    default:
      return tb.random(0, 1 << 20);
  }
}

std::string case_text(const Placement& placement, uint32_t cols, uint32_t rows) {
  char text[200];
  std::snprintf(text, sizeof text,
                "post-process %s, %u values per row, src %s stride %u, dst %s stride %u, %u and "
                "%u rows",
                pair_name(placement.in_fmt, placement.out_fmt).c_str(), cols,
                hex(placement.src).c_str(), placement.src_stride, hex(placement.dst).c_str(),
                placement.dst_stride, rows, 2 * rows);
  return text;
}

// Post-processes of R and 2R packed rows of 16L values without flags, from one input format to
// each of the given output formats, with the destination at each line of one bank period above
// a quarter of the scratchpad. Each destination line takes one of the three source offsets in
// turn, because every pairing would take about 3.5 CPU hours on the large build. The last
// result of each pair is stored and compared with the model.
void pp_placement_rate(Tb& tb, uint8_t in_fmt, const std::vector<uint8_t>& outputs) {
  start_engine(tb);
  steady_memory(tb, 0);
  MmSpace space(tb);
  uint32_t line = tb.cfg.line_bytes;
  uint32_t banks = tb.cfg.build == 0 ? 16 : 8;
  uint32_t rows = tb.cfg.build == 0 ? kRowsLarge : kRowsSmall;
  uint32_t cols = kBeatsPerRow * tb.cfg.lanes;
  uint32_t base = tb.cfg.spad_bytes / 4;
  double expected = double(kBeatsPerRow);

  // source loaded once at 0, read from each offset
  uint32_t src_stride = cols * in_bytes(in_fmt);
  uint32_t source_bytes = kSourceOffsets[2] + 2 * rows * src_stride;
  std::vector<uint32_t> values(source_bytes / in_bytes(in_fmt));
  for (auto& value : values) value = source_value(tb, in_fmt);
  std::vector<uint8_t> data = words(values, in_bytes(in_fmt));
  uint64_t source_mem = space.mem_take(data.size());
  tb.mem_write(source_mem, data.data(), data.size());
  mm_run(tb, {cmd_load_row(space.tag++, source_mem, 0, source_bytes)},
         source_bytes / tb.cfg.bus_bytes);
  uint64_t result_mem = space.dest_take(2 * rows * cols * 4);

  std::vector<Placement> placements;
  uint32_t turn = 0;
  for (uint8_t out_fmt : outputs) {
    uint32_t dst_stride = cols * out_bytes(out_fmt);
    for (uint32_t offset = 0; offset < banks; offset++) {
      Placement placement{in_fmt, out_fmt, kSourceOffsets[turn++ % 3], base + offset * line,
                          src_stride, dst_stride, {0, 0}, 0.0};
      for (int size = 0; size < 2; size++) {
        PostArgs post;
        post.in_fmt = in_fmt;
        post.out_fmt = out_fmt;
        post.rows = rows << size;
        post.cols = cols;
        post.src = placement.src;
        post.dst = placement.dst;
        post.src_stride = src_stride;
        post.dst_stride = dst_stride;
        uint64_t before = tb.read_counter(reg::kCyclesLo);
        tb.submit({cmd_post_full(space.tag++, post)});
        mm_wait(tb, budget(post.rows * kBeatsPerRow));
        placement.cycles[size] = tb.read_counter(reg::kCyclesLo) - before;
      }

      uint64_t added = placement.cycles[1] > placement.cycles[0]
                           ? placement.cycles[1] - placement.cycles[0]
                           : 0;
      placement.per_row = double(added) / double(rows);
      placements.push_back(placement);
      std::string figure = ratio(placement.per_row) + " cycles per row (" +
                           std::to_string(placement.cycles[0]) + " and " +
                           std::to_string(placement.cycles[1]) + " busy cycles)";
      tb.note("RATE " + case_text(placement, cols, rows) + ": " + figure);
      tb.check(added > 0 && placement.per_row <= expected + kRounding,
               case_text(placement, cols, rows) + ": " + figure + ", expected " +
                   ratio(expected));

      // a run stopped by the wall-clock limit keeps the figures it has
      std::fflush(stdout);
    }

    const Placement& last = placements.back();
    uint32_t result_bytes = 2 * rows * dst_stride;
    mm_run(tb, {cmd_store_row(space.tag++, result_mem, last.dst, result_bytes)},
           result_bytes / tb.cfg.bus_bytes);
  }

  // worst placement of each pair
  tb.note("RATE pair, worst cycles per row, source, destination, placements above " +
          ratio(expected));
  for (size_t first = 0; first < placements.size();) {
    size_t last = first;
    size_t worst = first;
    size_t above = 0;
    while (last < placements.size() && placements[last].in_fmt == placements[first].in_fmt &&
           placements[last].out_fmt == placements[first].out_fmt) {
      if (placements[last].per_row > placements[worst].per_row) worst = last;
      if (placements[last].per_row > expected + kRounding) above++;
      last++;
    }
    const Placement& slowest = placements[worst];
    tb.note("RATE " + pair_name(slowest.in_fmt, slowest.out_fmt) + ", " + ratio(slowest.per_row) +
            ", " + hex(slowest.src) + ", " + hex(slowest.dst) + ", " + std::to_string(above) +
            " of " + std::to_string(last - first));
    first = last;
  }

  // slowest placements over every pair
  std::vector<Placement> slow;
  for (const Placement& placement : placements)
    if (placement.per_row > expected + kRounding) slow.push_back(placement);
  std::stable_sort(slow.begin(), slow.end(), [](const Placement& left, const Placement& right) {
    return left.per_row > right.per_row;
  });
  tb.note("RATE " + std::to_string(slow.size()) + " of " + std::to_string(placements.size()) +
          " placements above " + ratio(expected) + " cycles per row");
  for (size_t i = 0; i < slow.size() && i < 20; i++)
    tb.note("RATE slow " + ratio(slow[i].per_row) + " " + case_text(slow[i], cols, rows));
}

const std::vector<uint8_t> kWideOutputs = {kOutFp32, kOutBf16};
const std::vector<uint8_t> kByteOutputs = {kOutE4m3, kOutE5m2, kOutInt8};
const std::vector<uint8_t> kIntegerWideOutputs = {kOutInt32, kOutFp32, kOutBf16};

}  // namespace

JM_TEST(pp_rate_placements_fp32_wide) { pp_placement_rate(tb, kKindFp32, kWideOutputs); }

JM_TEST(pp_rate_placements_fp32_byte) { pp_placement_rate(tb, kKindFp32, kByteOutputs); }

JM_TEST(pp_rate_placements_bf16_wide) { pp_placement_rate(tb, kKindBf16, kWideOutputs); }

JM_TEST(pp_rate_placements_bf16_byte) { pp_placement_rate(tb, kKindBf16, kByteOutputs); }

JM_TEST(pp_rate_placements_int32_wide) { pp_placement_rate(tb, kKindInt32, kIntegerWideOutputs); }

JM_TEST(pp_rate_placements_int32_byte) { pp_placement_rate(tb, kKindInt32, kByteOutputs); }

JM_TEST(pp_rate_placements_uint32_wide) {
  pp_placement_rate(tb, kKindUint32, kIntegerWideOutputs);
}

JM_TEST(pp_rate_placements_uint32_byte) { pp_placement_rate(tb, kKindUint32, kByteOutputs); }

}  // namespace jm
