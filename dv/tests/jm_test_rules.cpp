#include <cmath>
#include <cstdlib>
#include <cstring>
#include <map>
#include <set>

#include "jm_test_mm.h"
#include "jm_test_pp.h"

namespace jm {

namespace {

float float_of(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, 4);
  return value;
}

// INT8 conversion as specified, written apart from the model
uint8_t int8_code(float value, bool ovf_nan) {
  if (std::isnan(value)) return ovf_nan ? 0x80 : 0x00;
  double rounded = std::isinf(value) ? value : std::nearbyint(double(value));
  if (rounded < -128.0 || rounded > 127.0) return ovf_nan || rounded < 0 ? 0x80 : 0x7F;
  return uint8_t(int32_t(rounded));
}

uint32_t overflow_code(uint8_t out_fmt, bool negative, bool ovf_nan) {
  uint32_t sign = negative ? (out_fmt == kOutBf16 ? 0x8000u : 0x80u) : 0u;
  if (out_fmt == kOutBf16) return sign | (ovf_nan ? 0x7F80u : 0x7F7Fu);
  return sign | (ovf_nan ? 0x7Cu : 0x7Bu);
}

uint32_t mem_value(Tb& tb, uint64_t addr, uint32_t bytes) {
  uint32_t value = 0;
  for (uint32_t i = 0; i < bytes; i++) value |= uint32_t(tb.axi.mem.read8(addr + i)) << (8 * i);
  return value;
}

void expect_value(Tb& tb, uint64_t addr, uint32_t bytes, uint32_t expected, const std::string& what) {
  uint32_t got = mem_value(tb, addr, bytes);
  tb.check(got == expected, what + " is " + hex(got) + ", expected " + hex(expected));
}

uint32_t moderate_value(Tb& tb) {
  return tb.random(0, 1) << 31 | tb.random(120, 129) << 23 | tb.random(0, 0x7FFFFF);
}

// INT8 matmul of 4 x 4 x 2 with B all ones, so C row m holds the sum of A row m in every
// column; C goes from region on
struct SumMatmul {
  MatmulArgs args;
  uint32_t region = 0;
};

SumMatmul sum_matmul(Flow& flow, const int8_t (&a)[4][2], const std::vector<uint32_t>& scales) {
  Tb& tb = flow.tb;
  uint32_t line = tb.cfg.line_bytes;
  SumMatmul s;
  MatmulArgs& mm = s.args;
  mm.m = 4;
  mm.n = 4;
  mm.k = 2;
  mm.a_stride = line;
  mm.b_stride = line;
  mm.a_addr = 0;
  mm.b_addr = 4 * line;
  mm.vec_addr = 6 * line;
  mm.c_stride = line;
  s.region = 8 * line;

  std::vector<uint8_t> a_bytes(4 * line, 0);
  for (int m = 0; m < 4; m++)
    for (int k = 0; k < 2; k++) a_bytes[m * line + k] = uint8_t(a[m][k]);
  std::vector<uint8_t> b_bytes(2 * line, 0);
  for (int k = 0; k < 2; k++)
    for (int n = 0; n < 4; n++) b_bytes[k * line + n] = 1;
  flow.load(0, a_bytes);
  flow.load(uint32_t(mm.b_addr), b_bytes);
  flow.load(mm.vec_addr, words(scales));
  return s;
}

// every output of one INT8 matmul in both overflow modes, stored to memory; returns the
// memory address of each C as (ovf_nan, scaled)
std::map<std::pair<bool, bool>, uint64_t> run_sum_matmuls(Flow& flow, SumMatmul& s, uint8_t out_fmt) {
  Tb& tb = flow.tb;
  uint32_t line = tb.cfg.line_bytes;
  std::map<std::pair<bool, bool>, uint64_t> stored;
  uint32_t c_addr = s.region;
  for (bool ovf_nan : {false, true}) {
    for (bool scaled : {false, true}) {
      MatmulArgs c = s.args;
      c.output = out_fmt | (ovf_nan ? kOutputOvfNan : 0) | (scaled ? kOutputScale : 0);
      c.c_addr = c_addr;
      flow.add(cmd_matmul(flow.tag(), c), 100);
      stored[{ovf_nan, scaled}] = flow.store(c_addr, 4 * out_bytes(out_fmt), 4, line);
      c_addr += 4 * line;
    }
  }
  return stored;
}

// one row of FP32 values through a post-process to out_fmt in both modes; returns the memory
// address of each result row by ovf_nan
std::map<bool, uint64_t> run_post_row(Flow& flow, const std::vector<uint32_t>& values, uint8_t out_fmt,
                                      uint32_t src, uint32_t dst) {
  uint32_t line = flow.tb.cfg.line_bytes;
  std::map<bool, uint64_t> stored;
  for (bool ovf_nan : {false, true}) {
    PostArgs post;
    post.out_fmt = out_fmt;
    post.ovf_nan = ovf_nan;
    post.cols = uint32_t(values.size());
    post.src = src;
    post.dst = dst;
    flow.add(cmd_post_full(flow.tag(), post), values.size());
    stored[ovf_nan] = flow.store(dst, post.cols * out_bytes(out_fmt));
    dst += round_up(post.cols * 4, line);
  }
  return stored;
}

// a single command that must fail; the design's record must be FAILED with the cause
void expect_failure(Tb& tb, const Cmd& cmd, uint8_t cause, const std::string& what) {
  uint32_t slot = tb.model.tail();
  run_case(tb, what, {cmd}, 20000);
  Record record = tb.dut_records(slot, 1)[0];
  tb.check(record.status == kFailed && record.cause == cause,
           what + ": record " + status_name(record.status) + " " + cause_name(record.cause) +
               ", expected FAILED " + cause_name(cause));
}

}  // namespace

// Values below -128 after rounding saturate to -128 (0x80) and values above 127 to 127, and
// every overflow gives 0x80 in NaN mode. Both the post-processor and the matmul drain.
JM_TEST(rule_int8_saturation) {
  Flow flow(tb);
  uint32_t line = tb.cfg.line_bytes;

  std::vector<uint32_t> values;
  for (float value : {-127.5f, -128.0f, -128.5f, -128.50002f, -129.0f, -129.5f, -1.0e6f, 127.49998f,
                      127.5f, 300.0f, -1.5f, -0.5f})
    values.push_back(bits_of(value));
  for (uint32_t bits : {0xFF7FFFFFu, 0xFF800000u, 0x7F800000u, 0x7FC00000u, 0xFFC00001u, 0x80000000u})
    values.push_back(bits);
  uint32_t src = 64 * line;
  flow.load(src, words(values));
  auto post_rows = run_post_row(flow, values, kOutInt8, src, 72 * line);

  const int8_t a[4][2] = {{-128, -128}, {-128, -1}, {-128, 0}, {127, 1}};
  const float scales[4] = {1.0f, 0.5f, 1.00390625f, -1.0f};
  SumMatmul s = sum_matmul(flow, a, {bits_of(scales[0]), bits_of(scales[1]), bits_of(scales[2]),
                                     bits_of(scales[3])});
  auto drains = run_sum_matmuls(flow, s, kOutInt8);
  flow.run();

  for (bool ovf_nan : {false, true}) {
    std::string mode = ovf_nan ? "NaN mode" : "saturate mode";
    for (size_t i = 0; i < values.size(); i++)
      expect_value(tb, post_rows[ovf_nan] + i, 1, int8_code(float_of(values[i]), ovf_nan),
                   "post-process INT8 of " + hex(values[i]) + " in " + mode);
    for (bool scaled : {false, true}) {
      for (int m = 0; m < 4; m++) {
        for (int n = 0; n < 4; n++) {
          float value = float(a[m][0] + a[m][1]) * (scaled ? scales[n] : 1.0f);
          expect_value(tb, drains[{ovf_nan, scaled}] + 4ull * m + n, 1, int8_code(value, ovf_nan),
                       "drain INT8 of " + std::to_string(value) + " in " + mode);
        }
      }
    }
  }
}

// Overflow to E5M2 and BF16 in NaN mode gives the infinity of the value's sign, in saturate
// mode the largest finite value of that sign. Both the post-processor and the matmul drain.
JM_TEST(rule_overflow_inf_sign) {
  Flow flow(tb);
  uint32_t line = tb.cfg.line_bytes;

  // value, then whether it overflows E5M2 and BF16
  struct Value {
    uint32_t bits;
    bool e5m2;
    bool bf16;
  };
  const std::vector<Value> values = {
      {bits_of(61440.0f), true, false},  {bits_of(-61440.0f), true, false},
      {bits_of(61439.996f), false, false}, {bits_of(-65536.0f), true, false},
      {0x7F7FFFFFu, true, true},         {0xFF7FFFFFu, true, true},
      {0x7F800000u, true, true},         {0xFF800000u, true, true},
      {0x7F7F8000u, true, true},         {0xFF7F8000u, true, true},
      {0x7F7F7FFFu, true, false},        {0xFF7F7FFFu, true, false},
      {bits_of(-57344.0f), false, false}, {bits_of(1.0f), false, false},
      {bits_of(-1.0f), false, false},    {0xC77FF000u, true, false},
  };
  std::vector<uint32_t> bits;
  for (const Value& value : values) bits.push_back(value.bits);
  uint32_t src = 64 * line;
  flow.load(src, words(bits));
  auto e5m2_rows = run_post_row(flow, bits, kOutE5m2, src, 72 * line);
  auto bf16_rows = run_post_row(flow, bits, kOutBf16, src, 80 * line);

  // C row sums of 1, -1, 2 and -2 times column scales that overflow E5M2, BF16 or both
  const int8_t a[4][2] = {{1, 0}, {-1, 0}, {1, 1}, {-1, -1}};
  const int sums[4] = {1, -1, 2, -2};
  const uint32_t scales[4] = {0x7F7F8000u, bits_of(61440.0f), bits_of(32768.0f), bits_of(1.0f)};
  SumMatmul s = sum_matmul(flow, a, {scales[0], scales[1], scales[2], scales[3]});
  auto e5m2_drains = run_sum_matmuls(flow, s, kOutE5m2);
  s.region += 16 * line;
  auto bf16_drains = run_sum_matmuls(flow, s, kOutBf16);
  flow.run();

  for (bool ovf_nan : {false, true}) {
    std::string mode = ovf_nan ? " in NaN mode" : " in saturate mode";
    for (size_t i = 0; i < values.size(); i++) {
      bool negative = values[i].bits >> 31;
      if (values[i].e5m2)
        expect_value(tb, e5m2_rows[ovf_nan] + i, 1, overflow_code(kOutE5m2, negative, ovf_nan),
                     "post-process E5M2 of " + hex(values[i].bits) + mode);
      if (values[i].bf16)
        expect_value(tb, bf16_rows[ovf_nan] + 2 * i, 2, overflow_code(kOutBf16, negative, ovf_nan),
                     "post-process BF16 of " + hex(values[i].bits) + mode);
    }
    for (int m = 0; m < 4; m++) {
      bool negative = sums[m] < 0;
      std::string row = " of row " + std::to_string(m) + " column ";
      for (int n = 0; n < 3; n++) {
        bool e5m2 = n < 2 || std::abs(sums[m]) > 1;
        if (e5m2)
          expect_value(tb, e5m2_drains[{ovf_nan, true}] + 4ull * m + n, 1,
                       overflow_code(kOutE5m2, negative, ovf_nan), "drain E5M2" + row + std::to_string(n) + mode);
        if (n == 0)
          expect_value(tb, bf16_drains[{ovf_nan, true}] + 8ull * m, 2,
                       overflow_code(kOutBf16, negative, ovf_nan), "drain BF16" + row + "0" + mode);
      }
    }
  }
}

// function codes 8 to 15 of a post-process and of a matmul fail with FIELD
JM_TEST(rule_function_codes) {
  start_engine(tb, 4);
  uint32_t line = tb.cfg.line_bytes;
  MatmulArgs mm = small_matmul(line);
  mm.output = kOutFp32;
  PostArgs post;
  post.cols = 4;
  post.src = 16 * line;
  post.dst = 20 * line;

  // the same commands with a defined function run
  MatmulArgs legal_mm = mm;
  legal_mm.function = 6;
  PostArgs legal_post = post;
  legal_post.function = 7;
  run_case(tb, "legal function codes", {cmd_matmul(1, legal_mm), cmd_post_full(2, legal_post)}, 20000);
  for (const Record& record : tb.dut_records(0, 2))
    tb.check(record.status == kDone, "legal function code: record " + status_name(record.status));

  for (uint8_t code = 8; code < 16; code++) {
    MatmulArgs bad_mm = mm;
    bad_mm.function = code;
    expect_failure(tb, cmd_matmul(uint16_t(0x100 + code), bad_mm), kCauseField,
                   "matmul with function " + std::to_string(code));
    PostArgs bad_post = post;
    bad_post.function = code;
    expect_failure(tb, cmd_post_full(uint16_t(0x200 + code), bad_post), kCauseField,
                   "post-process with function " + std::to_string(code));
  }
}

// Row sums over a NaN, over opposite infinities and over a NaN made by a step give 0x7FC00000.
// Rows of 20 values put the NaN in the first and in the second chunk.
JM_TEST(rule_row_sum_nan) {
  Flow flow(tb);
  uint32_t line = tb.cfg.line_bytes;
  const uint32_t cols = 20;
  const uint32_t rows = 6;
  uint32_t stride = round_up(4 * cols, line);

  std::vector<uint32_t> matrix(rows * cols);
  for (auto& value : matrix) value = moderate_value(tb);
  matrix[0 * cols + 3] = 0x7FC00000u;
  matrix[1 * cols + 17] = 0x7F800001u;
  matrix[2 * cols + 0] = 0xFFC12345u;
  matrix[3 * cols + 5] = 0x7F800000u;
  matrix[3 * cols + 18] = 0xFF800000u;
  matrix[4 * cols + 2] = 0x7F800000u;
  const uint32_t src = 0;
  flow.load(src, words(matrix), 4 * cols, stride);

  // column 2 scaled by zero turns the infinity of row 4 into a NaN
  std::vector<uint32_t> vectors(cols, bits_of(1.0f));
  vectors[2] = 0;
  const uint32_t vec = 32 * line;
  flow.load(vec, words(vectors));
  const uint32_t row_values = vec + round_up(4 * cols, line);
  flow.load(row_values, words(std::vector<uint32_t>(rows, 0)));

  // expected sum of each row, 0 where the sum is not checked
  struct Case {
    uint8_t flags;
    uint32_t expected[rows];
  };
  const uint32_t nan = kFp32NaN;
  const Case cases[] = {
      {kPostRowSum, {nan, nan, nan, nan, 0x7F800000u, 0}},
      {kPostRowSum | kPostScale, {nan, nan, nan, nan, nan, 0}},
      {kPostRowSum | kPostSubExp, {nan, nan, nan, 0x7F800000u, 0x7F800000u, 0}},
      {kPostRowMax, {nan, nan, nan, 0x7F800000u, 0x7F800000u, 0}},
  };
  uint32_t dst = 40 * line;
  uint32_t red = 0x8000;
  std::vector<std::pair<uint64_t, uint64_t>> stored;
  for (const Case& c : cases) {
    PostArgs post;
    post.flags = c.flags;
    post.rows = rows;
    post.cols = cols;
    post.src = src;
    post.dst = dst;
    post.src_stride = stride;
    post.dst_stride = stride;
    post.red = red;
    post.vec = vec;
    post.row_value = row_values;
    flow.add(cmd_post_full(flow.tag(), post), rows * cols);
    uint64_t values = flow.store(dst, 4 * cols, rows, stride);
    stored.push_back({flow.store(red, 4 * rows), values});
    dst += rows * stride;
    red += round_up(4 * rows, line);
  }
  flow.run();

  for (size_t i = 0; i < sizeof cases / sizeof cases[0]; i++) {
    for (uint32_t r = 0; r < rows; r++) {
      if (cases[i].expected[r])
        expect_value(tb, stored[i].first + 4 * r, 4, cases[i].expected[r],
                     "reduction of case " + std::to_string(i) + " row " + std::to_string(r));
    }
  }
  // NaN results of the plain pass are canonical too
  expect_value(tb, stored[0].second + 2 * 4 * cols, 4, nan, "row 2 column 0 of the plain pass");
  expect_value(tb, stored[0].second + 4 * cols + 4 * 17, 4, nan, "row 1 column 17 of the plain pass");
}

// C rows or batches that share bytes. Every byte written once must be exact, and every byte
// written more than once must hold that byte of one of the C elements written to it.
JM_TEST(rule_c_overlap) {
  start_engine(tb, 6);
  fast_memory(tb);
  MmSpace space(tb);

  // a c_stride of -1 keeps the stride of the plan
  struct Case {
    const char* what;
    bool c_mem;
    uint32_t m;
    uint32_t batch;
    int c_stride;
    uint32_t c_batch_stride;
  };
  const Case cases[] = {
      {"rows 13 bytes apart in memory, off the bus width", true, 6, 1, 13, 0},
      {"rows at one address in memory", true, 4, 1, 0, 0},
      {"batches 64 bytes apart in memory", true, 4, 3, 32, 1},
      {"batches 64 bytes apart in the scratchpad", false, 4, 3, -1, 1},
  };
  for (const Case& c : cases) {
    MmShape shape = mm_shape(c.c_mem ? kMmCMem : 0, 0, 0, c.m, 8, 32);
    shape.batch = c.batch;
    shape.unaligned = c.c_stride == 13;
    MmPlan plan = space.plan(shape);
    MatmulArgs& mm = plan.args;
    if (c.c_stride >= 0) mm.c_stride = uint32_t(c.c_stride);
    mm.c_batch_stride = c.c_batch_stride;
    plan.matmul = cmd_matmul(space.tag++, mm);
    mm_run(tb, mm_ring(plan), plan.work);

    // operand bytes from the memory the loads read
    auto operand = [&](const Cmd& load, uint64_t spad_addr) {
      uint64_t mem_addr = cmd_field(load, 8, 8);
      return int8_t(tb.axi.mem.read8(mem_addr + spad_addr - cmd_field(load, 16, 4)));
    };
    std::map<uint64_t, std::set<uint8_t>> candidates;
    std::map<uint64_t, uint32_t> writes;
    for (uint32_t b = 0; b < mm.batch; b++) {
      for (uint32_t m = 0; m < mm.m; m++) {
        for (uint32_t n = 0; n < mm.n; n++) {
          int32_t sum = 0;
          for (uint32_t k = 0; k < mm.k; k++)
            sum += operand(plan.loads[0], mm.a_addr + 64ull * b * mm.a_batch_stride + m * mm.a_stride + k) *
                   operand(plan.loads[1], mm.b_addr + 64ull * b * mm.b_batch_stride + k * mm.b_stride + n);
          uint64_t addr = mm.c_addr + 64ull * b * mm.c_batch_stride + uint64_t(m) * mm.c_stride + 4 * n;
          for (int i = 0; i < 4; i++) {
            candidates[addr + i].insert(uint8_t(uint32_t(sum) >> (8 * i)));
            writes[addr + i]++;
          }
        }
      }
    }

    // C in the scratchpad is read back through the store of its first batch's range
    uint64_t offset = c.c_mem ? 0 : plan.c_mem - mm.c_addr;
    uint32_t shared = 0;
    for (const auto& [addr, values] : candidates) {
      uint8_t got = tb.axi.mem.read8(addr + offset);
      if (writes[addr] > 1) shared++;
      if (values.count(got)) continue;
      tb.check(false, std::string(c.what) + ": byte " + hex(addr) + " written " +
                          std::to_string(writes[addr]) + " times is " + hex(got) +
                          ", which no C element wrote there");
    }
    tb.check(shared > 0, std::string(c.what) + ": no byte was written twice");
    tb.note(std::string(c.what) + ": " + std::to_string(candidates.size()) + " bytes, " +
            std::to_string(shared) + " written more than once");
  }
}

// A source beat is L values of any input format, so a row of n values takes ceil(n/L) cycles.
// Busy cycles of 80 rows less those of 16 rows, per row, must come within 0.95 of that.
JM_TEST(rule_pp_source_beats) {
  start_engine(tb);
  steady_memory(tb, 0);
  MmSpace space(tb);
  uint32_t lanes = tb.cfg.lanes;
  uint32_t line = tb.cfg.line_bytes;
  const uint32_t row_counts[2] = {16, 80};

  struct Case {
    uint8_t in_fmt;
    uint32_t cols;
    const char* what;
  };
  const Case cases[] = {
      {kKindFp32, lanes + 1, "FP32, L + 1 columns"},
      {kKindBf16, 2 * lanes + 1, "BF16, 2L + 1 columns"},
      {kKindBf16, 4 * lanes, "BF16, 4L columns"},
      {kKindInt32, lanes, "INT32, L columns"},
  };
  for (const Case& c : cases) {
    uint32_t in_size = c.in_fmt == kKindBf16 ? 2 : 4;
    uint32_t src_stride = round_up(c.cols * in_size, line);
    uint32_t dst_stride = round_up(c.cols * 4, line);
    std::vector<uint32_t> values(row_counts[1] * src_stride / in_size);
    for (auto& value : values) value = moderate_value(tb) >> (in_size == 2 ? 16 : 0);
    std::vector<uint8_t> data = words(values, in_size);
    uint64_t source = space.mem_take(data.size());
    tb.mem_write(source, data.data(), data.size());
    uint32_t src = space.spad_take(uint32_t(data.size()));
    uint32_t dst = space.spad_take(row_counts[1] * dst_stride);
    mm_run(tb, {cmd_load_row(space.tag++, source, src, uint32_t(data.size()))},
           data.size() / tb.cfg.bus_bytes);

    uint64_t cycles[2];
    for (int size = 0; size < 2; size++) {
      PostArgs post;
      post.in_fmt = c.in_fmt;
      post.rows = row_counts[size];
      post.cols = c.cols;
      post.src = src;
      post.dst = dst;
      post.src_stride = src_stride;
      post.dst_stride = dst_stride;
      cycles[size] = busy_cycles(tb, {cmd_post_full(space.tag++, post)}, post.rows * 4);
    }
    mm_run(tb, {cmd_store_row(space.tag++, space.dest_take(row_counts[1] * dst_stride), dst,
                              row_counts[1] * dst_stride)},
           row_counts[1] * dst_stride / tb.cfg.bus_bytes);
    space.rewind();

    uint32_t beats = (c.cols + lanes - 1) / lanes;
    double per_row = cycles[1] > cycles[0]
                         ? double(cycles[1] - cycles[0]) / double(row_counts[1] - row_counts[0])
                         : 0.0;
    double rate = per_row > 0.0 ? beats / per_row : 0.0;
    tb.note(std::string("RATE post-process ") + c.what + ": " + ratio(per_row) +
            " cycles per row for " + std::to_string(beats) + " beats, " + ratio(rate) +
            " source beats per cycle");
    tb.check(rate >= 0.95, std::string("post-process ") + c.what + " at " + ratio(rate) +
                               " source beats per cycle, pass figure 0.950");
  }
}

// A scratchpad address of a matmul with bits set at or above the scratchpad size fails with
// RANGE. The field keeps every bit, so the address must not wrap to its low bits.
JM_TEST(rule_spad_high_bits) {
  start_engine(tb, 4);
  uint32_t line = tb.cfg.line_bytes;
  uint64_t size = tb.cfg.spad_bytes;

  MatmulArgs mm = small_matmul(line);
  MatmulArgs fp = mm;
  fp.flags = kMmAScaled | kMmBScaled;
  fp.a_fmt = 2;
  fp.b_fmt = 2;
  fp.output = kOutFp32;
  fp.a_scale_addr = 16 * line;
  fp.b_scale_addr = 16 * line + 4;
  MatmulArgs vec = mm;
  vec.output = kOutFp32 | kOutputScale;
  vec.vec_addr = 20 * line;
  run_case(tb, "legal addresses", {cmd_matmul(1, mm), cmd_matmul(2, fp), cmd_matmul(3, vec)}, 20000);
  for (const Record& record : tb.dut_records(0, 3))
    tb.check(record.status == kDone, "legal addresses: record " + status_name(record.status));

  // 24-bit fields reach bit 23, the 48-bit operand fields bit 47
  struct Case {
    const char* what;
    uint64_t addr;
    MatmulArgs args;
  };
  std::vector<Case> cases;
  for (uint64_t high : {size, uint64_t(1) << 23, uint64_t(1) << 40, uint64_t(1) << 47}) {
    MatmulArgs a = mm;
    a.a_addr += high;
    cases.push_back({"a_addr", a.a_addr, a});
    MatmulArgs b = mm;
    b.b_addr += high;
    cases.push_back({"b_addr", b.b_addr, b});
    MatmulArgs c = mm;
    c.c_addr += high;
    cases.push_back({"c_addr", c.c_addr, c});
    if (high >> 24) continue;
    MatmulArgs a_scale = fp;
    a_scale.a_scale_addr += uint32_t(high);
    cases.push_back({"a_scale_addr", a_scale.a_scale_addr, a_scale});
    MatmulArgs b_scale = fp;
    b_scale.b_scale_addr += uint32_t(high);
    cases.push_back({"b_scale_addr", b_scale.b_scale_addr, b_scale});
    MatmulArgs vectors = vec;
    vectors.vec_addr += uint32_t(high);
    cases.push_back({"vec_addr", vectors.vec_addr, vectors});
  }
  uint16_t tag = 0x100;
  for (const Case& c : cases)
    expect_failure(tb, cmd_matmul(tag++, c.args), kCauseRange,
                   std::string("matmul with ") + c.what + " " + hex(c.addr));
}

}  // namespace jm
