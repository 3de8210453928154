#pragma once

#include <algorithm>
#include <random>
#include <string>
#include <vector>

#include "jm_model_fp.h"
#include "jm_test_util.h"

namespace jm {

struct Extent {
  bool memory;
  bool write;
  uint64_t low;
  uint64_t high;
};

inline uint64_t cmd_bytes(const Cmd& cmd, int offset, int size) {
  uint64_t value = 0;
  for (int i = 0; i < size; i++) value |= uint64_t(cmd.bytes[offset + i]) << (8 * i);
  return value;
}

// Bounding ranges of the scratchpad and memory bytes a load, store or matmul touches. Other
// commands return false and are never moved.
inline bool command_extents(const BuildCfg& cfg, const Cmd& cmd, std::vector<Extent>* extents) {
  extents->clear();
  uint8_t opcode = cmd.bytes[0];
  if (opcode == kOpLoad || opcode == kOpStore) {
    uint64_t row = cmd_bytes(cmd, 4, 4);
    uint64_t count1 = cmd_bytes(cmd, 20, 2);
    uint64_t count2 = cmd_bytes(cmd, 22, 2);
    uint64_t mem = cmd_bytes(cmd, 8, 8);
    uint64_t spad = cmd_bytes(cmd, 16, 4);
    uint64_t mem_end = mem + (count2 - 1) * cmd_bytes(cmd, 28, 4) + (count1 - 1) * cmd_bytes(cmd, 24, 4) + row;
    uint64_t spad_end = spad + (count2 - 1) * cmd_bytes(cmd, 36, 4) + (count1 - 1) * cmd_bytes(cmd, 32, 4) + row;
    bool load = opcode == kOpLoad;
    extents->push_back({true, !load, mem, mem_end});
    extents->push_back({false, load, spad, spad_end});
    return true;
  }
  if (opcode != kOpMatmul) return false;

  uint8_t flags = cmd.bytes[1];
  uint8_t a_fmt = cmd.bytes[4] & 0xF;
  uint8_t b_fmt = cmd.bytes[4] >> 4;
  uint8_t out_fmt = cmd.bytes[5] & 0xF;
  uint64_t m = cmd_bytes(cmd, 8, 2) + 1;
  uint64_t n = cmd_bytes(cmd, 10, 2) + 1;
  uint64_t k = cmd_bytes(cmd, 12, 2) + 1;
  uint64_t batch = cmd_bytes(cmd, 14, 2) + 1;
  bool a_trans = flags & 0x08;
  bool b_trans = flags & 0x10;
  auto stored = [](uint8_t format, uint64_t count) { return format == kFmtE2m1 ? (count + 1) / 2 : count; };
  const uint32_t out_bytes_of[6] = {4, 4, 2, 1, 1, 1};
  struct Side {
    bool memory;
    uint64_t base;
    uint64_t stride;
    uint64_t batch_bytes;
    uint64_t rows;
    uint64_t row_bytes;
  };
  Side sides[3] = {
      {bool(flags & 0x01), cmd_bytes(cmd, 16, 6), cmd_bytes(cmd, 34, 3), 64 * cmd_bytes(cmd, 43, 3),
       a_trans ? k : m, stored(a_fmt, a_trans ? m : k)},
      {bool(flags & 0x02), cmd_bytes(cmd, 22, 6), cmd_bytes(cmd, 37, 3), 64 * cmd_bytes(cmd, 46, 3),
       b_trans ? n : k, stored(b_fmt, b_trans ? k : n)},
      {bool(flags & 0x04), cmd_bytes(cmd, 28, 6), cmd_bytes(cmd, 40, 3), 64 * cmd_bytes(cmd, 49, 3), m,
       n * out_bytes_of[out_fmt < 6 ? out_fmt : 0]},
  };
  for (int side = 0; side < 3; side++) {
    const Side& s = sides[side];
    uint64_t end = s.base + (batch - 1) * s.batch_bytes + (s.rows - 1) * s.stride + s.row_bytes;
    extents->push_back({s.memory, side == 2, s.base, end});
  }
  uint64_t blocks = (k + 31) / 32;
  if (flags & 0x20) extents->push_back({false, false, cmd_bytes(cmd, 52, 3), cmd_bytes(cmd, 52, 3) + m * blocks});
  if (flags & 0x40) extents->push_back({false, false, cmd_bytes(cmd, 55, 3), cmd_bytes(cmd, 55, 3) + n * blocks});
  if (cmd.bytes[5] & 0x60) {
    uint64_t vec = cmd_bytes(cmd, 58, 3);
    extents->push_back({false, false, vec, vec + 4 * n + cfg.line_bytes + 4 * n});
  }
  if (flags & 0x07) {
    uint64_t staging = cmd_bytes(cmd, 61, 3);
    uint64_t low = (staging & 0x3FFF) * 64;
    extents->push_back({false, true, low, low + (staging >> 14) * 1024});
  }
  return true;
}

inline bool independent(const std::vector<Extent>& left, const std::vector<Extent>& right) {
  for (const Extent& a : left)
    for (const Extent& b : right)
      if (a.memory == b.memory && (a.write || b.write) && a.low < b.high && b.low < a.high) return false;
  return true;
}

// Runs the batch on two copies of the model, once in ring order and once with independent
// neighbours swapped at random, and reports any byte of memory, scratchpad or semaphore that
// differs. Batches in which a command fails are skipped, because the failure cancels different
// commands in the two orders.
inline void check_order_free(Tb& tb, const std::vector<Cmd>& batch) {
  // a generator of its own keeps the stimulus of the test unchanged
  std::mt19937_64 order_rng(tb.seed * 31 + tb.cycle);
  std::vector<Cmd> moved = batch;
  std::vector<Extent> left;
  std::vector<Extent> right;
  uint32_t swaps = 0;
  for (int pass = 0; pass < 4; pass++) {
    for (size_t i = 0; i + 1 < moved.size(); i++) {
      if (!command_extents(tb.cfg, moved[i], &left) || !command_extents(tb.cfg, moved[i + 1], &right))
        continue;
      if (!independent(left, right) || (order_rng() & 1)) continue;
      std::swap(moved[i], moved[i + 1]);
      swaps++;
    }
  }

  Model in_order = tb.model;
  Model swapped = tb.model;
  in_order.fp_log_path.clear();
  swapped.fp_log_path.clear();
  auto run = [&](Model& model, const std::vector<Cmd>& cmds) {
    uint32_t tail = model.tail();
    for (const Cmd& cmd : cmds) {
      model.mem.write(model.ring_base() + 64ull * tail, cmd.bytes.data(), 64);
      tail = (tail + 1) % model.slots();
    }
    model.reg_write(reg::kRingTail, tail);
    model.run();
  };
  run(in_order, batch);
  run(swapped, moved);
  if (in_order.halted() || swapped.halted() || !in_order.idle() || !swapped.idle()) return;

  // ring slots and records name the commands, so they are taken from the ring-order copy
  uint64_t ring_bytes = 64ull * in_order.slots();
  std::vector<uint8_t> bytes(ring_bytes);
  in_order.mem.read(in_order.ring_base(), bytes.data(), ring_bytes);
  swapped.mem.write(in_order.ring_base(), bytes.data(), ring_bytes);
  in_order.mem.read(in_order.cq_base(), bytes.data(), 8ull * in_order.slots());
  swapped.mem.write(in_order.cq_base(), bytes.data(), 8ull * in_order.slots());

  SparseMem undefined = in_order.mem_undefined;
  for (const auto& entry : swapped.mem_undefined.pages()) {
    uint64_t base = entry.first * SparseMem::kPageBytes;
    for (uint64_t i = 0; i < SparseMem::kPageBytes; i++)
      if (swapped.mem_undefined.read8(base + i)) undefined.write8(base + i, 1);
  }
  auto diffs = compare_mem(in_order.mem, swapped.mem, undefined, 4);
  for (const auto& diff : diffs)
    tb.check(false, "model memory " + hex(diff.addr) + " depends on the order of independent commands");
  uint32_t spad_diffs = 0;
  for (uint32_t i = 0; i < tb.cfg.spad_bytes; i++)
    spad_diffs += !in_order.spad_undefined[i] && !swapped.spad_undefined[i] && in_order.spad[i] != swapped.spad[i];
  tb.check(spad_diffs == 0, "model scratchpad differs in " + std::to_string(spad_diffs) +
                                " bytes between two orders of independent commands");
  for (uint32_t sem = 0; sem < 16; sem++)
    tb.check(in_order.reg_read(reg::kSem0 + 4 * sem) == swapped.reg_read(reg::kSem0 + 4 * sem),
             "model SEM" + std::to_string(sem) + " depends on the order of independent commands");
  tb.note("order check: " + std::to_string(swaps) + " swaps of independent neighbours");
}

}  // namespace jm
