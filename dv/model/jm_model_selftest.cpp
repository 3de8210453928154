#include <cstdio>
#include <random>

#include "jm_model.h"
#include "jm_model_cvt.h"

namespace {

int failures = 0;

void expect(bool condition, const char* text) {
  if (!condition) {
    failures++;
    std::printf("model self-test: %s\n", text);
  }
}

void put(uint8_t* bytes, int offset, uint64_t value, int size) {
  for (int i = 0; i < size; i++) bytes[offset + i] = uint8_t(value >> (8 * i));
}

struct Ring {
  jm::Model& model;
  uint32_t tail = 0;

  void push(const uint8_t* bytes) {
    model.mem.write(model.ring_base() + 64ull * tail, bytes, 64);
    tail = (tail + 1) % model.slots();
    model.reg_write(jm::reg::kRingTail, tail);
  }
};

void setup(jm::Model& model) {
  model.reset();
  model.reg_write(jm::reg::kRingBaseLo, 0x10000000);
  model.reg_write(jm::reg::kRingSize, 6);
  model.reg_write(jm::reg::kCqBaseLo, 0x20000000);
  model.reg_write(jm::reg::kCtrl, 1);
}

void gemm_check(int build, std::mt19937_64& rng) {
  jm::Model model(jm::BuildCfg::make(build));
  setup(model);
  Ring ring{model};
  uint32_t line = model.cfg.line_bytes;
  for (int iter = 0; iter < 20; iter++) {
    uint32_t m = 1 + rng() % 70, n = 1 + rng() % 70, k = 1 + rng() % 300;
    uint8_t a_fmt = rng() % 2, b_fmt = rng() % 2;
    uint32_t a_stride = (k + line - 1) / line * line, b_stride = (n + line - 1) / line * line;
    uint32_t c_stride = (4 * n + line - 1) / line * line;
    uint32_t a_addr = 0, b_addr = m * a_stride, c_addr = b_addr + k * b_stride;
    for (uint32_t i = 0; i < c_addr; i++) {
      model.spad[i] = uint8_t(rng());
      model.spad_undefined[i] = 0;
    }
    uint8_t cmd[64] = {};
    cmd[0] = jm::kOpMatmul;
    cmd[4] = uint8_t(a_fmt | b_fmt << 4);
    put(cmd, 8, m - 1, 2);
    put(cmd, 10, n - 1, 2);
    put(cmd, 12, k - 1, 2);
    put(cmd, 16, a_addr, 6);
    put(cmd, 22, b_addr, 6);
    put(cmd, 28, c_addr, 6);
    put(cmd, 34, a_stride, 3);
    put(cmd, 37, b_stride, 3);
    put(cmd, 40, c_stride, 3);
    ring.push(cmd);
    model.run();
    expect(!model.halted(), "legal matmul failed");
    for (uint32_t row = 0; row < m; row++) {
      for (uint32_t col = 0; col < n; col++) {
        int64_t sum = 0;
        for (uint32_t i = 0; i < k; i++) {
          uint8_t a = model.spad[a_addr + row * a_stride + i];
          uint8_t b = model.spad[b_addr + i * b_stride + col];
          sum += (a_fmt ? int64_t(a) : int64_t(int8_t(a))) * (b_fmt ? int64_t(b) : int64_t(int8_t(b)));
        }
        uint32_t got = 0;
        for (int byte = 0; byte < 4; byte++)
          got |= uint32_t(model.spad[c_addr + row * c_stride + 4 * col + byte]) << (8 * byte);
        if (got != uint32_t(sum)) {
          expect(false, "matmul element differs from the direct sum");
          return;
        }
      }
    }
  }
}

void dma_check(std::mt19937_64& rng) {
  jm::Model model(jm::BuildCfg::make(1));
  setup(model);
  Ring ring{model};
  for (uint64_t i = 0; i < 0x10000; i++) model.mem.write8(0x40000000 + i, uint8_t(rng()));
  uint8_t cmd[64] = {};
  cmd[0] = jm::kOpLoad;
  put(cmd, 4, 5, 4);
  put(cmd, 8, 0x40000003, 8);
  put(cmd, 16, 100, 4);
  put(cmd, 20, 3, 2);
  put(cmd, 22, 2, 2);
  put(cmd, 24, 7, 4);
  put(cmd, 28, 1000, 4);
  put(cmd, 32, 9, 4);
  put(cmd, 36, 40, 4);
  ring.push(cmd);
  cmd[0] = jm::kOpStore;
  put(cmd, 8, 0x50000001, 8);
  put(cmd, 24, 6, 4);
  put(cmd, 28, 50, 4);
  ring.push(cmd);
  model.run();
  expect(model.records.size() == 2 && model.records[1].status == jm::kDone, "DMA pair did not retire");
  for (uint32_t i2 = 0; i2 < 2; i2++)
    for (uint32_t i1 = 0; i1 < 3; i1++)
      for (uint32_t b = 0; b < 5; b++) {
        uint8_t src = model.mem.read8(0x40000003 + i2 * 1000 + i1 * 7 + b);
        expect(model.spad[100 + i2 * 40 + i1 * 9 + b] == src, "load byte misplaced");
        expect(model.mem.read8(0x50000001 + i2 * 50 + i1 * 6 + b) == src, "store byte misplaced");
        expect(!model.mem_undefined.read8(0x50000001 + i2 * 50 + i1 * 6 + b), "stored byte undefined");
      }
}

void error_check() {
  jm::Model model(jm::BuildCfg::make(0));
  setup(model);
  Ring ring{model};
  uint8_t fence[64] = {jm::kOpFence};
  uint8_t bad[64] = {jm::kOpFence, 1, 0x34, 0x12};
  ring.push(fence);
  ring.push(bad);
  ring.push(fence);
  ring.push(fence);
  model.run();
  expect(model.halted(), "illegal fence did not halt");
  expect(model.records.size() == 4, "expected four records");
  expect(model.records[1].status == jm::kFailed && model.records[1].cause == jm::kCauseField &&
             model.records[1].tag == 0x1234,
         "bad fence record");
  expect(model.records[3].status == jm::kCancelled && model.records[3].tag == 0, "cancel record");
  expect(model.reg_read(jm::reg::kErrIndex) == 1 && model.reg_read(jm::reg::kErrCause) == 2,
         "error registers");
  expect(model.reg_read(jm::reg::kIntStatus) == jm::reg::kIntErrorHalt, "error interrupt");
  expect(model.reg_read(jm::reg::kRetired) == 4 && model.head() == 4, "retired count");
  expect(model.reg_write(jm::reg::kRingSize, 3) == jm::kSlverr, "ring size written while enabled");
  model.reg_write(jm::reg::kCtrl, 5);
  expect(!model.halted() && model.reg_read(jm::reg::kErrCause) == 0, "clear error");
  model.reg_write(jm::reg::kCtrl, 0);
  expect(model.reg_write(jm::reg::kRingSize, 17) == jm::kSlverr, "ring size 17 accepted");
  expect(model.reg_write(jm::reg::kRingSize, 16) == jm::kOkay, "ring size 16 refused");
  for (uint32_t offset : {jm::reg::kId, jm::reg::kStatus, jm::reg::kRetired, jm::reg::kErrCause,
                          jm::reg::kCyclesLo, jm::reg::kActiveHi}) {
    uint32_t before = model.reg_read(offset);
    expect(model.reg_write(offset, ~before) == jm::kOkay, "write to a read-only register not OKAY");
    expect(model.reg_read(offset) == before, "write to a read-only register changed it");
  }
}

struct Matrix {
  uint32_t rows;
  uint32_t cols;
  std::vector<uint8_t> codes;
};

// stored form of a logical matrix, transposed or not, E2M1 packed two a byte along the stored row
std::vector<uint8_t> stored(const Matrix& x, bool trans, bool packed, uint32_t stride) {
  uint32_t rows = trans ? x.cols : x.rows;
  uint32_t cols = trans ? x.rows : x.cols;
  std::vector<uint8_t> bytes(uint64_t(rows) * stride, 0);
  for (uint32_t r = 0; r < rows; r++)
    for (uint32_t c = 0; c < cols; c++) {
      uint8_t code = trans ? x.codes[uint64_t(c) * x.cols + r] : x.codes[uint64_t(r) * x.cols + c];
      if (packed)
        bytes[uint64_t(r) * stride + c / 2] |= uint8_t((code & 0xF) << (c & 1 ? 4 : 0));
      else
        bytes[uint64_t(r) * stride + c] = code;
    }
  return bytes;
}

void place(jm::Model& model, bool memory, uint64_t addr, const std::vector<uint8_t>& bytes) {
  if (memory) {
    model.mem.write(addr, bytes.data(), bytes.size());
    return;
  }
  for (uint64_t i = 0; i < bytes.size(); i++) {
    model.spad[addr + i] = bytes[i];
    model.spad_undefined[addr + i] = 0;
  }
}

// every placement, transpose and batch against plain scratchpad matmuls of the same operands
void placement_check(int build, std::mt19937_64& rng) {
  const uint8_t pairs[5][2] = {{0, 1}, {1, 1}, {2, 3}, {3, 2}, {4, 4}};
  for (int iter = 0; iter < 40; iter++) {
    jm::Model plain(jm::BuildCfg::make(build));
    jm::Model full(jm::BuildCfg::make(build));
    setup(plain);
    setup(full);
    Ring plain_ring{plain};
    Ring full_ring{full};
    uint32_t line = plain.cfg.line_bytes;
    auto up = [&](uint64_t value) { return uint32_t((value + line - 1) / line * line); };

    uint8_t a_fmt = pairs[iter % 5][0], b_fmt = pairs[iter % 5][1];
    bool fp = a_fmt >= 2;
    bool packed = a_fmt == 4;
    uint32_t m = 1 + rng() % 40, n = 1 + rng() % 40, k = 1 + rng() % 80, batch = 1 + rng() % 3;
    uint8_t flags = uint8_t(iter < 8 ? iter : rng() % 32);
    if (fp) flags |= uint8_t((rng() % 4) << 5);
    bool a_trans = flags & 0x08, b_trans = flags & 0x10;
    uint32_t blocks = (k + 31) / 32;
    uint32_t c_row = 4 * n;

    std::vector<Matrix> a_list, b_list;
    for (uint32_t i = 0; i < batch; i++) {
      Matrix a{m, k, std::vector<uint8_t>(uint64_t(m) * k)};
      Matrix b{k, n, std::vector<uint8_t>(uint64_t(k) * n)};
      for (auto& code : a.codes) code = uint8_t(packed ? rng() % 16 : rng());
      for (auto& code : b.codes) code = uint8_t(packed ? rng() % 16 : rng());
      a_list.push_back(a);
      b_list.push_back(b);
    }
    std::vector<uint8_t> a_scales(uint64_t(m) * blocks), b_scales(uint64_t(n) * blocks);
    for (auto& scale : a_scales) scale = uint8_t(120 + rng() % 14);
    for (auto& scale : b_scales) scale = uint8_t(120 + rng() % 14);

    // plain layout: A, B, C, scales in the scratchpad
    uint32_t pa_stride = up(packed ? (k + 1) / 2 : k), pb_stride = up(packed ? (n + 1) / 2 : n);
    uint32_t pc_stride = up(c_row);
    uint32_t pa = 0, pb = pa + m * pa_stride, pc = pb + k * pb_stride;
    uint32_t pa_scale = pc + m * pc_stride, pb_scale = pa_scale + up(m * blocks);

    // full layout: operands in the scratchpad low, memory at 0x40000000, staging at the top
    uint32_t a_rows = a_trans ? k : m, a_cols = a_trans ? m : k;
    uint32_t b_rows = b_trans ? n : k, b_cols = b_trans ? k : n;
    uint32_t a_stride = up(packed ? (a_cols + 1) / 2 : a_cols) + line * (rng() % 2);
    uint32_t b_stride = up(packed ? (b_cols + 1) / 2 : b_cols);
    uint32_t c_stride = up(c_row) + line * (rng() % 2);
    uint32_t a_batch = (a_rows * a_stride + 63) / 64 + rng() % 2;
    uint32_t b_batch = (b_rows * b_stride + 63) / 64;
    uint32_t c_batch = (m * c_stride + 63) / 64 + 1;
    uint64_t spad_next = 0;
    auto take = [&](bool memory, uint64_t mem_addr, uint64_t bytes) {
      if (memory) return mem_addr + rng() % 64;
      uint64_t addr = spad_next;
      spad_next = up(spad_next + bytes);
      return addr;
    };
    uint64_t fa = take(flags & 1, 0x40000000, 64ull * a_batch * batch);
    uint64_t fb = take(flags & 2, 0x48000000, 64ull * b_batch * batch);
    uint64_t fc = take(flags & 4, 0x50000000, 64ull * c_batch * batch);
    uint64_t fa_scale = take(false, 0, m * blocks);
    uint64_t fb_scale = take(false, 0, n * blocks);
    uint32_t staging_kib = full.cfg.spad_bytes / 8 / 1024;
    uint32_t staging_units = (full.cfg.spad_bytes - staging_kib * 1024) / 64;

    place(plain, false, pa_scale, a_scales);
    place(plain, false, pb_scale, b_scales);
    place(full, false, fa_scale, a_scales);
    place(full, false, fb_scale, b_scales);
    for (uint32_t i = 0; i < batch; i++) {
      place(full, flags & 1, fa + 64ull * a_batch * i, stored(a_list[i], a_trans, packed, a_stride));
      place(full, flags & 2, fb + 64ull * b_batch * i, stored(b_list[i], b_trans, packed, b_stride));
    }

    uint8_t cmd[64] = {};
    cmd[0] = jm::kOpMatmul;
    cmd[1] = flags;
    cmd[4] = uint8_t(a_fmt | b_fmt << 4);
    cmd[5] = fp ? 1 : 0;
    put(cmd, 8, m - 1, 2);
    put(cmd, 10, n - 1, 2);
    put(cmd, 12, k - 1, 2);
    put(cmd, 14, batch - 1, 2);
    put(cmd, 16, fa, 6);
    put(cmd, 22, fb, 6);
    put(cmd, 28, fc, 6);
    put(cmd, 34, a_stride, 3);
    put(cmd, 37, b_stride, 3);
    put(cmd, 40, c_stride, 3);
    put(cmd, 43, a_batch, 3);
    put(cmd, 46, b_batch, 3);
    put(cmd, 49, c_batch, 3);
    put(cmd, 52, fa_scale, 3);
    put(cmd, 55, fb_scale, 3);
    put(cmd, 61, staging_units | staging_kib << 14, 3);
    full_ring.push(cmd);
    full.run();
    if (full.halted() || full.records.size() != 1 || full.records[0].status != jm::kDone) {
      expect(false, "full matmul did not retire DONE");
      return;
    }

    for (uint32_t i = 0; i < batch; i++) {
      place(plain, false, pa, stored(a_list[i], false, packed, pa_stride));
      place(plain, false, pb, stored(b_list[i], false, packed, pb_stride));
      uint8_t ref[64] = {};
      ref[0] = jm::kOpMatmul;
      ref[1] = flags & 0x60;
      ref[4] = cmd[4];
      ref[5] = cmd[5];
      std::copy(cmd + 8, cmd + 14, ref + 8);
      put(ref, 16, pa, 6);
      put(ref, 22, pb, 6);
      put(ref, 28, pc, 6);
      put(ref, 34, pa_stride, 3);
      put(ref, 37, pb_stride, 3);
      put(ref, 40, pc_stride, 3);
      put(ref, 52, pa_scale, 3);
      put(ref, 55, pb_scale, 3);
      plain_ring.push(ref);
      plain.run();
      expect(!plain.halted(), "plain matmul failed");
      for (uint32_t row = 0; row < m; row++)
        for (uint32_t byte = 0; byte < c_row; byte++) {
          uint8_t want = plain.spad[pc + row * pc_stride + byte];
          uint64_t addr = fc + 64ull * c_batch * i + uint64_t(row) * c_stride + byte;
          uint8_t got = (flags & 4) ? full.mem.read8(addr) : full.spad[addr];
          bool undefined = (flags & 4) ? full.mem_undefined.read8(addr) : full.spad_undefined[addr];
          if (got != want || undefined) {
            std::printf("model self-test: flags 0x%02x formats %u,%u M=%u N=%u K=%u batch %u of %u\n",
                        flags, a_fmt, b_fmt, m, n, k, i, batch);
            expect(false, "placed, transposed or batched matmul differs from the plain one");
            return;
          }
        }
    }
    expect(!(flags & 7) || full.spad_undefined[uint64_t(staging_units) * 64],
           "staging region defined after a matmul with operands in memory");
  }

  // without full_matmul a transposed operand fails with FIELD
  jm::Model built(jm::BuildCfg::make(build));
  built.full_matmul = false;
  setup(built);
  Ring ring{built};
  uint8_t cmd[64] = {jm::kOpMatmul, 0x08};
  ring.push(cmd);
  built.run();
  expect(built.halted() && built.records[0].cause == jm::kCauseField,
         "transposed matmul accepted without full_matmul");
}

}  // namespace

// smallest staging region worked by hand from the buffer table, and its overlap and range causes
void staging_check() {
  struct Case {
    int build;
    uint8_t flags;
    uint8_t a_fmt;
    uint8_t b_fmt;
    uint8_t out_fmt;
    uint32_t smallest_kib;
  };
  const Case cases[] = {
      {0, 0x07, 0, 0, 1, 48},  {0, 0x0F, 4, 4, 1, 64}, {1, 0x07, 0, 0, 0, 7},
      {1, 0x12, 2, 3, 1, 1},   {1, 0x01, 4, 4, 1, 2},  {1, 0x1C, 1, 1, 5, 2},
  };
  for (const Case& c : cases) {
    for (int less = 0; less < 2; less++) {
      jm::Model model(jm::BuildCfg::make(c.build));
      setup(model);
      Ring ring{model};
      uint32_t kib = c.smallest_kib - less;
      uint8_t cmd[64] = {jm::kOpMatmul, c.flags};
      cmd[4] = uint8_t(c.a_fmt | c.b_fmt << 4);
      cmd[5] = c.out_fmt;
      put(cmd, 8, 99, 2);
      put(cmd, 10, 99, 2);
      put(cmd, 12, 99, 2);
      put(cmd, 16, c.flags & 1 ? 0x40000000 : 0, 6);
      put(cmd, 22, c.flags & 2 ? 0x48000000 : 0x8000, 6);
      put(cmd, 28, c.flags & 4 ? 0x50000000 : 0x10000, 6);
      put(cmd, 34, 128, 3);
      put(cmd, 37, 128, 3);
      put(cmd, 40, 512, 3);
      put(cmd, 61, (model.cfg.spad_bytes - 64 * 1024) / 64 | kib << 14, 3);
      ring.push(cmd);
      model.run();
      bool field = model.halted() && model.records[0].cause == jm::kCauseField;
      if (less ? !field : model.halted()) {
        std::printf("model self-test: build %d flags 0x%02x staging %u KiB\n", c.build, c.flags, kib);
        expect(false, "smallest staging region not where the buffer table puts it");
      }
    }
  }

  // B resident from 0x8000 over two batches with a gap, A and C in memory
  const uint32_t starts[] = {0x8000 + 0x4000, 0x8000 + 0x5000 + 0x1000, 0x3F000};
  const uint8_t causes[] = {jm::kCauseField, jm::kCauseField, jm::kCauseRange};
  for (int i = 0; i < 3; i++) {
    jm::Model model(jm::BuildCfg::make(1));
    setup(model);
    Ring ring{model};
    uint8_t cmd[64] = {jm::kOpMatmul, 0x05};
    put(cmd, 8, 31, 2);
    put(cmd, 10, 31, 2);
    put(cmd, 12, 127, 2);
    put(cmd, 14, 1, 2);
    put(cmd, 16, 0x40000000, 6);
    put(cmd, 22, 0x8000, 6);
    put(cmd, 28, 0x50000000, 6);
    put(cmd, 34, 128, 3);
    put(cmd, 37, 32, 3);
    put(cmd, 40, 128, 3);
    put(cmd, 46, 0x5000 / 64 + 0x1000 / 64, 3);
    put(cmd, 61, starts[i] / 64 | 8u << 14, 3);
    ring.push(cmd);
    model.run();
    if (!model.halted() || model.records[0].cause != causes[i]) {
      std::printf("model self-test: staging at 0x%x\n", starts[i]);
      expect(false, "staging overlap or range cause");
    }
  }
}

// conversion, reduction and decode results that the interface fixes, worked by hand
void rule_check() {
  using jm::convert_fp32;
  expect(convert_fp32(0xC3010000u, jm::kOutInt8, false) == 0x80, "INT8 of -129 does not saturate to -128");
  expect(convert_fp32(0x43000000u, jm::kOutInt8, false) == 0x7F, "INT8 of 128 does not saturate to 127");
  expect(convert_fp32(0xC3010000u, jm::kOutInt8, true) == 0x80, "INT8 of -129 in NaN mode is not 0x80");
  expect(convert_fp32(0x43000000u, jm::kOutInt8, true) == 0x80, "INT8 of 128 in NaN mode is not 0x80");
  expect(convert_fp32(0xC7700000u, jm::kOutE5m2, true) == 0xFC, "E5M2 of -61440 in NaN mode is not -Inf");
  expect(convert_fp32(0x47700000u, jm::kOutE5m2, true) == 0x7C, "E5M2 of 61440 in NaN mode is not +Inf");
  expect(convert_fp32(0xC7700000u, jm::kOutE5m2, false) == 0xFB, "E5M2 of -61440 does not saturate");
  expect(convert_fp32(0xFF7F8000u, jm::kOutBf16, true) == 0xFF80, "BF16 overflow in NaN mode is not -Inf");
  expect(convert_fp32(0xFF7F8000u, jm::kOutBf16, false) == 0xFF7F, "BF16 overflow does not saturate");
  expect(jm::reduce_row({0x3F800000u, 0xFFC12345u, 0x40000000u}, false) == jm::kFp32NaN,
         "row sum with a NaN is not the canonical NaN");
  expect(jm::reduce_row({0x7F800000u, 0xFF800000u}, false) == jm::kFp32NaN,
         "row sum of opposite infinities is not the canonical NaN");

  // function code 8 of a post-process, a scale address at the scratchpad size for each build
  for (int build = 0; build < 2; build++) {
    jm::Model model(jm::BuildCfg::make(build));
    setup(model);
    Ring ring{model};
    uint8_t post[64] = {jm::kOpPost};
    post[4] = 0x22;
    post[5] = 8;
    put(post, 10, 3, 2);
    put(post, 16, 0x1000, 4);
    ring.push(post);
    model.run();
    expect(model.halted() && model.records[0].cause == jm::kCauseField, "function code 8 not FIELD");

    jm::Model scaled(jm::BuildCfg::make(build));
    setup(scaled);
    Ring scaled_ring{scaled};
    uint8_t cmd[64] = {jm::kOpMatmul, 0x20};
    cmd[4] = 0x22;
    cmd[5] = 1;
    put(cmd, 8, 3, 2);
    put(cmd, 10, 3, 2);
    put(cmd, 12, 3, 2);
    put(cmd, 22, 0x1000, 6);
    put(cmd, 28, 0x2000, 6);
    put(cmd, 34, 64, 3);
    put(cmd, 37, 64, 3);
    put(cmd, 40, 64, 3);
    put(cmd, 52, scaled.cfg.spad_bytes, 3);
    scaled_ring.push(cmd);
    scaled.run();
    expect(scaled.halted() && scaled.records[0].cause == jm::kCauseRange,
           "scale address at the scratchpad size not RANGE");
  }
}

int main() {
  std::mt19937_64 rng(7);
  gemm_check(0, rng);
  gemm_check(1, rng);
  dma_check(rng);
  placement_check(0, rng);
  placement_check(1, rng);
  staging_check();
  error_check();
  rule_check();
  std::printf("%s model self-test seed=7\n", failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
