#pragma once

#include <array>
#include <cstdint>

#include "jm_model.h"

namespace jm {

struct Cmd {
  std::array<uint8_t, 64> bytes{};

  Cmd& put(int offset, uint64_t value, int size) {
    for (int i = 0; i < size; i++) bytes[offset + i] = uint8_t(value >> (8 * i));
    return *this;
  }
};

inline Cmd cmd_header(uint8_t opcode, uint16_t tag, uint8_t flags = 0) {
  Cmd cmd;
  cmd.put(0, opcode, 1).put(1, flags, 1).put(2, tag, 2);
  return cmd;
}

struct DmaArgs {
  uint32_t row_bytes = 1;
  uint64_t mem_addr = 0;
  uint32_t spad_addr = 0;
  uint32_t count1 = 1;
  uint32_t count2 = 1;
  uint32_t mem_stride1 = 0;
  uint32_t mem_stride2 = 0;
  uint32_t spad_stride1 = 0;
  uint32_t spad_stride2 = 0;
};

inline Cmd cmd_dma(uint8_t opcode, uint16_t tag, const DmaArgs& a) {
  Cmd cmd = cmd_header(opcode, tag);
  cmd.put(4, a.row_bytes, 4)
      .put(8, a.mem_addr, 8)
      .put(16, a.spad_addr, 4)
      .put(20, a.count1, 2)
      .put(22, a.count2, 2)
      .put(24, a.mem_stride1, 4)
      .put(28, a.mem_stride2, 4)
      .put(32, a.spad_stride1, 4)
      .put(36, a.spad_stride2, 4);
  return cmd;
}

inline Cmd cmd_load(uint16_t tag, const DmaArgs& a) { return cmd_dma(kOpLoad, tag, a); }
inline Cmd cmd_store(uint16_t tag, const DmaArgs& a) { return cmd_dma(kOpStore, tag, a); }

inline Cmd cmd_load_row(uint16_t tag, uint64_t mem_addr, uint32_t spad_addr, uint32_t bytes) {
  DmaArgs a;
  a.row_bytes = bytes;
  a.mem_addr = mem_addr;
  a.spad_addr = spad_addr;
  return cmd_load(tag, a);
}

inline Cmd cmd_store_row(uint16_t tag, uint64_t mem_addr, uint32_t spad_addr, uint32_t bytes) {
  DmaArgs a;
  a.row_bytes = bytes;
  a.mem_addr = mem_addr;
  a.spad_addr = spad_addr;
  return cmd_store(tag, a);
}

struct MatmulArgs {
  uint8_t flags = 0;
  uint8_t a_fmt = 0;
  uint8_t b_fmt = 0;
  uint8_t output = 0;
  uint8_t function = 0;
  uint32_t m = 1;
  uint32_t n = 1;
  uint32_t k = 1;
  uint32_t batch = 1;
  uint64_t a_addr = 0;
  uint64_t b_addr = 0;
  uint64_t c_addr = 0;
  uint32_t a_stride = 0;
  uint32_t b_stride = 0;
  uint32_t c_stride = 0;
  uint32_t a_batch_stride = 0;
  uint32_t b_batch_stride = 0;
  uint32_t c_batch_stride = 0;
  uint32_t a_scale_addr = 0;
  uint32_t b_scale_addr = 0;
  uint32_t vec_addr = 0;
  uint32_t staging = 0;
};

inline Cmd cmd_matmul(uint16_t tag, const MatmulArgs& a) {
  Cmd cmd = cmd_header(kOpMatmul, tag, a.flags);
  cmd.put(4, uint32_t(a.a_fmt & 0xF) | uint32_t(a.b_fmt & 0xF) << 4, 1)
      .put(5, a.output, 1)
      .put(6, a.function, 1)
      .put(8, a.m - 1, 2)
      .put(10, a.n - 1, 2)
      .put(12, a.k - 1, 2)
      .put(14, a.batch - 1, 2)
      .put(16, a.a_addr, 6)
      .put(22, a.b_addr, 6)
      .put(28, a.c_addr, 6)
      .put(34, a.a_stride, 3)
      .put(37, a.b_stride, 3)
      .put(40, a.c_stride, 3)
      .put(43, a.a_batch_stride, 3)
      .put(46, a.b_batch_stride, 3)
      .put(49, a.c_batch_stride, 3)
      .put(52, a.a_scale_addr, 3)
      .put(55, a.b_scale_addr, 3)
      .put(58, a.vec_addr, 3)
      .put(61, a.staging, 3);
  return cmd;
}

inline Cmd cmd_wait(uint16_t tag, uint8_t sem, uint32_t value) {
  Cmd cmd = cmd_header(kOpWait, tag);
  cmd.put(4, sem, 1).put(8, value, 4);
  return cmd;
}

inline Cmd cmd_signal(uint16_t tag, uint8_t sem, uint32_t value) {
  Cmd cmd = cmd_header(kOpSignal, tag);
  cmd.put(4, sem, 1).put(8, value, 4);
  return cmd;
}

inline Cmd cmd_signal_mem(uint16_t tag, uint64_t addr, uint32_t value) {
  Cmd cmd = cmd_header(kOpSignal, tag, 1);
  cmd.put(8, value, 4).put(16, addr, 8);
  return cmd;
}

inline Cmd cmd_fence(uint16_t tag) { return cmd_header(kOpFence, tag); }

inline Cmd cmd_interrupt(uint16_t tag, uint8_t vector) {
  Cmd cmd = cmd_header(kOpInterrupt, tag);
  cmd.put(4, vector, 1);
  return cmd;
}

inline Cmd cmd_post(uint16_t tag, uint8_t flags, uint32_t rows, uint32_t cols, uint32_t src,
                    uint32_t dst, uint32_t stride) {
  Cmd cmd = cmd_header(kOpPost, tag, flags);
  cmd.put(4, 0x22, 1)
      .put(8, rows - 1, 2)
      .put(10, cols - 1, 2)
      .put(12, src, 4)
      .put(16, dst, 4)
      .put(20, stride, 4)
      .put(24, stride, 4);
  return cmd;
}

}  // namespace jm
