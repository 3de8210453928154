#include <cstdio>
#include <fstream>

#include "jm_test_util.h"

namespace jm {

std::string shape_text(const GemmShape& shape) {
  static const char* kFormats[] = {"s8", "u8"};
  return "M=" + std::to_string(shape.m) + " N=" + std::to_string(shape.n) + " K=" +
         std::to_string(shape.k) + " " + kFormats[shape.a_fmt] + "x" + kFormats[shape.b_fmt];
}

bool run_gemm(Tb& tb, const GemmShape& shape, const std::string& dump_name, int fill) {
  uint32_t line = tb.cfg.line_bytes;
  MatmulArgs mm;
  mm.m = shape.m;
  mm.n = shape.n;
  mm.k = shape.k;
  mm.a_fmt = shape.a_fmt;
  mm.b_fmt = shape.b_fmt;
  place_operands(mm, 0, line, shape.k, shape.n, 4 * shape.n);
  uint64_t c_bytes = uint64_t(shape.m) * mm.c_stride;
  if (mm.c_addr + c_bytes > tb.cfg.spad_bytes) return false;

  uint64_t a_mem = kSourceBase;
  uint64_t b_mem = kSourceBase + (uint64_t(shape.m) * shape.k + 4095) / 4096 * 4096;
  uint64_t c_mem = kDestBase;
  std::vector<uint8_t> a(uint64_t(shape.m) * shape.k);
  std::vector<uint8_t> b(uint64_t(shape.k) * shape.n);
  for (auto& byte : a) byte = fill >= 0 ? uint8_t(fill) : uint8_t(tb.rng());
  for (auto& byte : b) byte = fill >= 0 ? uint8_t(fill) : uint8_t(tb.rng());
  tb.mem_write(a_mem, a.data(), a.size());
  tb.mem_write(b_mem, b.data(), b.size());

  DmaArgs load_a = dma_rows(a_mem, uint32_t(mm.a_addr), shape.k, shape.m, mm.a_stride);
  DmaArgs load_b = dma_rows(b_mem, uint32_t(mm.b_addr), shape.n, shape.k, mm.b_stride);
  DmaArgs store_c = dma_rows(c_mem, uint32_t(mm.c_addr), 4 * shape.n, shape.m, mm.c_stride);

  uint64_t active_before = tb.read_counter(reg::kActiveLo);
  uint64_t model_active_before = tb.model.active_rows;
  tb.submit({cmd_load(1, load_a), cmd_load(2, load_b), cmd_matmul(3, mm), cmd_store(4, store_c)});

  uint64_t passes = (shape.k + tb.cfg.rows - 1) / tb.cfg.rows;
  uint64_t n_tiles = (shape.n + tb.cfg.cols - 1) / tb.cfg.cols;
  uint64_t rows = (std::max<uint64_t>(shape.m, 24) + tb.cfg.rows) * passes * n_tiles;
  uint64_t beats = (a.size() + b.size() + c_bytes) / tb.cfg.bus_bytes + shape.m + shape.k;
  int errors_before = tb.errors();
  tb.wait_idle(budget(rows + 4 * beats));
  tb.compare_with_model();

  uint64_t active = tb.read_counter(reg::kActiveLo) - active_before;
  uint64_t want_active = tb.model.active_rows - model_active_before;
  tb.check(active == want_active, "ACTIVE grew by " + std::to_string(active) + " for " +
                                      shape_text(shape) + ", expected " + std::to_string(want_active));
  if (tb.errors() != errors_before) tb.note("failing GEMM " + shape_text(shape));

  if (!dump_name.empty()) {
    std::vector<uint8_t> c(uint64_t(shape.m) * shape.n * 4);
    tb.axi.mem.read(c_mem, c.data(), c.size());
    tb.dump(dump_name + ".a", a.data(), a.size());
    tb.dump(dump_name + ".b", b.data(), b.size());
    tb.dump(dump_name + ".c", c.data(), c.size());
    std::ofstream meta(tb.options.out_dir + "/" + dump_name + ".meta");
    meta << shape.m << " " << shape.n << " " << shape.k << " " << int(shape.a_fmt) << " "
         << int(shape.b_fmt) << "\n";
  }
  return true;
}

namespace {

std::vector<GemmShape> edge_shapes(const Tb& tb, uint8_t a_fmt, uint8_t b_fmt) {
  uint32_t r = tb.cfg.rows;
  std::vector<uint32_t> values = {1, r - 1, r, r + 1};
  if (tb.cfg.build == 1 || tb.options.long_run) values.push_back(3 * r + 5);
  std::vector<GemmShape> shapes;
  for (uint32_t value : values) {
    shapes.push_back({value, r + 1, r - 1, a_fmt, b_fmt});
    shapes.push_back({r - 1, value, r + 1, a_fmt, b_fmt});
    shapes.push_back({r + 1, r - 1, value, a_fmt, b_fmt});
  }
  shapes.push_back({1, 1, 1, a_fmt, b_fmt});
  shapes.push_back({r, r, r, a_fmt, b_fmt});
  if (tb.cfg.build == 1 || tb.options.long_run) {
    shapes.push_back({512, r + 1, r + 3, a_fmt, b_fmt});
    shapes.push_back({r + 1, 512, r - 1, a_fmt, b_fmt});
    shapes.push_back({r + 1, r - 1, 512, a_fmt, b_fmt});
    shapes.push_back({600, 2 * r + 1, 2 * r, a_fmt, b_fmt});
  }
  if (tb.options.long_run) shapes.push_back({512, 64, 512, a_fmt, b_fmt});
  return shapes;
}

void gemm_set(Tb& tb, uint8_t a_fmt, uint8_t b_fmt, const std::string& prefix) {
  start_engine(tb);
  auto shapes = edge_shapes(tb, a_fmt, b_fmt);
  for (size_t i = 0; i < shapes.size(); i++) {
    bool ran = run_gemm(tb, shapes[i], prefix + "_" + std::to_string(i));
    tb.check(ran, "shape does not fit the scratchpad: " + shape_text(shapes[i]));
  }
  tb.note(std::to_string(shapes.size()) + " GEMMs");
}

}  // namespace

JM_TEST(gemm_s8_s8) { gemm_set(tb, 0, 0, "gemm_s8_s8"); }
JM_TEST(gemm_u8_s8) { gemm_set(tb, 1, 0, "gemm_u8_s8"); }
JM_TEST(gemm_s8_u8) { gemm_set(tb, 0, 1, "gemm_s8_u8"); }
JM_TEST(gemm_u8_u8) { gemm_set(tb, 1, 1, "gemm_u8_u8"); }

// the largest K whose B fits the scratchpad, every element 255
JM_TEST(gemm_u8_u8_max_k) {
  start_engine(tb);
  uint32_t line = tb.cfg.line_bytes;
  uint32_t k = (tb.cfg.spad_bytes - line) / (line + 1) / 32 * 32;
  while (round_up(k, line) + uint64_t(k) * line + line > tb.cfg.spad_bytes) k -= 32;
  tb.note("K=" + std::to_string(k) + ", largest sum " + std::to_string(255ull * 255 * k));
  run_gemm(tb, {1, 1, k, 1, 1}, "gemm_max_k_uu", 255);
  run_gemm(tb, {1, 1, k, 0, 0}, "gemm_max_k_ss", 0x80);
  run_gemm(tb, {1, 1, k, 1, 0}, "gemm_max_k_us", -1);
}

// two dependent matmuls back to back, the second reading the first's inputs
JM_TEST(gemm_chain) {
  start_engine(tb);
  uint32_t r = tb.cfg.rows;
  for (int i = 0; i < 3; i++) run_gemm(tb, {2 * r + 3, r + 2, 2 * r - 1, uint8_t(i & 1), 0}, "");
}

}  // namespace jm
