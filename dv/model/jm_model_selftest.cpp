#include <cstdio>
#include <random>

#include "jm_model.h"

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
}

}  // namespace

int main() {
  std::mt19937_64 rng(7);
  gemm_check(0, rng);
  gemm_check(1, rng);
  dma_check(rng);
  error_check();
  std::printf("%s model self-test seed=7\n", failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
