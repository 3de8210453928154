#include <algorithm>
#include <cstdio>
#include <map>

#include "jm_test_mm.h"
#include "jm_test_pp.h"

namespace jm {

namespace {

constexpr uint32_t kBeatsPerRow = 8;
constexpr uint32_t kShortRows = 32;
constexpr uint32_t kLongRows = 128;

// random FP32 values of magnitude 2^-7 to 2^8
uint32_t moderate_fp32(Tb& tb) {
  return tb.random(0, 1) << 31 | tb.random(120, 135) << 23 | tb.random(0, 0x7FFFFF);
}

struct RowRateCase {
  uint8_t flags;
  const char* name;
};

// FP32 source of 8L columns over 128 rows, row values, vectors and two destinations, loaded
struct RowRateSetup {
  uint32_t cols = 0;
  uint32_t stride = 0;
  uint32_t src = 0;
  uint32_t dst[2] = {};
  uint32_t dst_bytes[2] = {};
  uint32_t row_values = 0;
  uint32_t red[2] = {};
  uint32_t vec = 0;
};

RowRateSetup row_rate_setup(MmSpace& space) {
  Tb& tb = space.tb;
  uint32_t line = tb.cfg.line_bytes;
  RowRateSetup s;
  s.cols = kBeatsPerRow * tb.cfg.lanes;
  s.stride = 4 * s.cols;
  std::vector<Cmd> setup;
  auto load = [&](const std::vector<uint32_t>& values) {
    std::vector<uint8_t> data = words(values);
    uint64_t source = space.mem_take(data.size());
    tb.mem_write(source, data.data(), data.size());
    uint32_t addr = space.spad_take(uint32_t(data.size()));
    setup.push_back(cmd_load_row(space.tag++, source, addr, uint32_t(data.size())));
    return addr;
  };

  std::vector<uint32_t> values(size_t(kLongRows) * s.cols);
  for (auto& value : values) value = moderate_fp32(tb);
  s.src = load(values);

  // positive row values of 2^3 to 2^9 keep exp(x - v) and x / v in range
  std::vector<uint32_t> row_values(kLongRows);
  for (auto& value : row_values) value = tb.random(130, 136) << 23 | tb.random(0, 0x7FFFFF);
  s.row_values = load(row_values);

  // channel scales near 1, biases of 1/8 to 1/2 at the next line after the scales
  uint32_t vector_words = round_up(4 * s.cols, line) / 4;
  std::vector<uint32_t> vectors(2 * vector_words);
  for (uint32_t i = 0; i < s.cols; i++) {
    vectors[i] = 0x3F800000u + tb.random(0, 0x7FFFFF);
    vectors[vector_words + i] = tb.random(0, 1) << 31 | (0x3E000000u + tb.random(0, 0xFFFFFF));
  }
  s.vec = load(vectors);

  const uint32_t rows[2] = {kShortRows, kLongRows};
  for (int size = 0; size < 2; size++) {
    s.dst_bytes[size] = rows[size] * s.stride;
    s.dst[size] = space.spad_take(s.dst_bytes[size]);
    s.red[size] = space.spad_take(4 * rows[size]);
  }
  mm_run(tb, setup, values.size() * 4 / tb.cfg.bus_bytes);
  return s;
}

// Busy cycles of the 128-row command less those of the 32-row command, per row, for each
// case; results of both are stored and compared with the model.
std::vector<double> cycles_per_row(Tb& tb, MmSpace& space, const RowRateSetup& s,
                                   const std::vector<RowRateCase>& cases) {
  std::vector<double> per_row;
  const uint32_t rows[2] = {kShortRows, kLongRows};
  for (const RowRateCase& c : cases) {
    uint64_t cycles[2];
    for (int size = 0; size < 2; size++) {
      PostArgs post;
      post.flags = c.flags;
      post.rows = rows[size];
      post.cols = s.cols;
      post.src = s.src;
      post.dst = s.dst[size];
      post.src_stride = s.stride;
      post.dst_stride = s.stride;
      post.row_value = s.row_values;
      post.red = s.red[size];
      post.vec = s.vec;
      cycles[size] =
          busy_cycles(tb, {cmd_post_full(space.tag++, post)}, post.rows * 2 * kBeatsPerRow);
    }
    std::vector<Cmd> stores;
    for (int size = 0; size < 2; size++) {
      stores.push_back(cmd_store_row(space.tag++, space.dest_take(s.dst_bytes[size]), s.dst[size],
                                     s.dst_bytes[size]));
      if (c.flags & (kPostRowMax | kPostRowSum))
        stores.push_back(cmd_store_row(space.tag++, space.dest_take(4 * rows[size]), s.red[size],
                                       4 * rows[size]));
    }
    mm_run(tb, stores, (s.dst_bytes[0] + s.dst_bytes[1]) / tb.cfg.bus_bytes);

    double value =
        cycles[1] > cycles[0] ? double(cycles[1] - cycles[0]) / double(kLongRows - kShortRows) : 0.0;
    tb.note(std::string("RATE post-process ") + c.name + ": " + std::to_string(cycles[0]) + " and " +
            std::to_string(cycles[1]) + " busy cycles for " + std::to_string(kShortRows) + " and " +
            std::to_string(kLongRows) + " rows of " + std::to_string(kBeatsPerRow) + " beats, " +
            ratio(value) + " cycles per row");
    per_row.push_back(value);
  }
  return per_row;
}

void check_row_rate(Tb& tb, const char* name, double measured, double figure) {
  double rate = measured > 0.0 ? figure / measured : 0.0;
  tb.check(rate >= 0.95, std::string("post-process ") + name + " at " + ratio(measured) +
                             " cycles per row against " + ratio(figure) + " specified, " +
                             ratio(rate) + " of the rate, pass figure 0.950");
}

}  // namespace

// Normalize adds one cycle per row to the source beats. FP32 rows of eight beats, 32 and 128
// rows, without and with normalize; the difference of their busy cycles over 96 rows must come
// within 0.95 of nine cycles per row, and the plain case within 0.95 of eight.
JM_TEST(pp_rate_normalize) {
  start_engine(tb);
  steady_memory(tb, 0);
  MmSpace space(tb);
  RowRateSetup s = row_rate_setup(space);
  const std::vector<RowRateCase> cases = {
      {0, "plain"},
      {kPostNormalize, "normalize"},
      {kPostNormalize | kPostScale | kPostBias, "normalize with scale and bias"},
  };
  std::vector<double> per_row = cycles_per_row(tb, space, s, cases);
  check_row_rate(tb, cases[0].name, per_row[0], kBeatsPerRow);
  for (size_t i = 1; i < cases.size(); i++) {
    tb.note(std::string("RATE ") + cases[i].name + " adds " + ratio(per_row[i] - per_row[0]) +
            " cycles per row to the plain case");
    check_row_rate(tb, cases[i].name, per_row[i], kBeatsPerRow + 1);
  }
}

// row_max and row_sum run at one source beat per cycle on the small build and insert one idle
// cycle after every fourth beat of a row on the large build. FP32 rows of eight beats, 32 and
// 128 rows; the difference of their busy cycles over 96 rows must come within 0.95 of 8 (small)
// or 10 (large) cycles per row.
JM_TEST(pp_rate_reduce) {
  start_engine(tb);
  steady_memory(tb, 0);
  MmSpace space(tb);
  RowRateSetup s = row_rate_setup(space);
  const std::vector<RowRateCase> cases = {
      {kPostRowMax, "row_max"},
      {kPostRowSum, "row_sum"},
      {kPostSubExp | kPostRowSum, "sub_exp with row_sum"},
      {kPostRowMax | kPostScale | kPostBias, "row_max with scale and bias"},
  };
  std::vector<double> per_row = cycles_per_row(tb, space, s, cases);
  double idle = tb.cfg.build == 0 ? kBeatsPerRow / 4 : 0;
  for (size_t i = 0; i < cases.size(); i++)
    check_row_rate(tb, cases[i].name, per_row[i], kBeatsPerRow + idle);
}

// Completion records are written at one per cycle once they fall due. Each group of a load of
// 128 beats and seven satisfied waits fills the eight entries of the retirement queue, so the
// waits are done before the load and the eight records are due together when it completes.
// AW handshakes of records within a group, over the cycles from its first to its last record
// AW, must come within 0.95 of one per cycle. Memory answers in the cycle after each request.
JM_TEST(cmd_rate_records) {
  const uint32_t kGroups = 16;
  const uint32_t kGroupSize = 8;
  steady_memory(tb, 0);
  start_engine(tb, 8);
  uint32_t load_bytes = 128 * tb.cfg.bus_bytes;

  std::vector<Cmd> ring;
  uint64_t source = kSourceBase;
  for (uint32_t group = 0; group < kGroups; group++) {
    tb.mem_random(source, load_bytes);
    ring.push_back(
        cmd_load_row(uint16_t(0x100 + group), source, (group % 8) * load_bytes, load_bytes));
    source += load_bytes + 4096;
    for (uint32_t i = 1; i < kGroupSize; i++)
      ring.push_back(cmd_wait(uint16_t(0x200 + group * 8 + i), 0, 0));
  }
  tb.axi.log_transfers = true;
  tb.axi.transfers.clear();
  tb.submit(ring);
  tb.wait_idle(budget(uint64_t(kGroups) * 200));
  tb.axi.log_transfers = false;

  std::map<uint32_t, uint64_t> record_aw;
  for (const Transfer& transfer : tb.axi.transfers) {
    if (transfer.kind != Transfer::kAw || transfer.id != kIdRecord) continue;
    uint32_t slot = uint32_t((transfer.addr - kCqBase) / 8);
    if (!record_aw.emplace(slot, transfer.cycle).second)
      tb.check(false, "second record AW for slot " + std::to_string(slot));
  }
  tb.check(record_aw.size() == ring.size(),
           std::to_string(record_aw.size()) + " record AWs, expected " + std::to_string(ring.size()));

  uint64_t intervals = 0;
  uint64_t cycles = 0;
  uint64_t widest = 0;
  for (uint32_t group = 0; group < kGroups; group++) {
    auto first = record_aw.find(group * kGroupSize);
    auto last = record_aw.find(group * kGroupSize + kGroupSize - 1);
    if (first == record_aw.end() || last == record_aw.end()) continue;
    uint64_t span = last->second - first->second;
    intervals += kGroupSize - 1;
    cycles += span;
    widest = std::max(widest, span);
  }
  double rate = cycles ? double(intervals) / double(cycles) : 0.0;
  tb.note("RATE records: " + std::to_string(intervals) + " record intervals in " +
          std::to_string(cycles) + " cycles over " + std::to_string(kGroups) + " groups of " +
          std::to_string(kGroupSize) + ", " + ratio(rate) + " records per cycle, widest group " +
          std::to_string(widest) + " cycles");
  tb.check(rate >= 0.95,
           "record writes at " + ratio(rate) + " per cycle within a group, pass figure 0.950");
  tb.compare_with_model();
}

// Fences with nothing outstanding retire as fast as fetch allows, like satisfied waits: one per
// cycle on the large build and one per four cycles on the small build, between the first and
// the last record W beat of 255 fences. Memory answers in the cycle after each request.
JM_TEST(cmd_rate_fences) {
  const uint32_t kCommands = 255;
  steady_memory(tb, 0);
  start_engine(tb, 8);

  std::vector<Cmd> cmds;
  for (uint32_t i = 0; i < kCommands; i++) cmds.push_back(cmd_fence(uint16_t(i)));
  for (auto& traffic : tb.axi.write_traffic) traffic = IdWriteTraffic{};
  tb.axi.log_transfers = true;
  tb.axi.transfers.clear();
  tb.submit(cmds);
  tb.wait_idle(budget(kCommands));
  tb.axi.log_transfers = false;

  // record B responses to the next record AW, to show whether a fence waits for the one before
  uint64_t gaps = 0;
  uint64_t gap_cycles = 0;
  bool b_seen = false;
  uint64_t last_b = 0;
  for (const Transfer& transfer : tb.axi.transfers) {
    if (transfer.id != kIdRecord) continue;
    if (transfer.kind == Transfer::kB) {
      b_seen = true;
      last_b = transfer.cycle;
    } else if (transfer.kind == Transfer::kAw && b_seen) {
      gaps++;
      gap_cycles += transfer.cycle - last_b;
    }
  }

  const IdWriteTraffic& records = tb.axi.write_traffic[kIdRecord];
  double per_command =
      records.beats > 1 ? double(records.last_w - records.first_w) / double(records.beats - 1) : 0.0;
  double allowed = tb.cfg.build == 0 ? 1.0 : 4.0;
  char text[200];
  std::snprintf(text, sizeof text,
                "RATE fences: %.2f cycles per command from the first to the last record, %.0f "
                "specified, %.2f cycles from a record's B to the next record's AW",
                per_command, allowed, gaps ? double(gap_cycles) / double(gaps) : 0.0);
  tb.note(text);
  tb.check(records.beats == kCommands, "record writes " + std::to_string(records.beats) +
                                           ", expected " + std::to_string(kCommands));
  tb.check(per_command > 0.0 && per_command <= allowed / 0.95,
           "fences at " + ratio(per_command) + " cycles per command, pass figure " +
               ratio(allowed / 0.95));
  tb.compare_with_model();
}

}  // namespace jm
