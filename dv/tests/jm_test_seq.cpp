#include <algorithm>

#include "jm_model_cvt.h"
#include "jm_model_fp.h"
#include "jm_test_mm.h"

namespace jm {

namespace {

uint64_t stored_bytes(uint8_t format, uint32_t count) {
  return format == kFmtE2m1 ? (uint64_t(count) + 1) / 2 : count;
}

uint32_t units_of(uint64_t bytes) { return uint32_t((bytes + 63) / 64); }

}  // namespace

MmSpace::MmSpace(Tb& test_bench, uint32_t kib) : tb(test_bench) {
  staging_kib = kib ? kib : tb.cfg.spad_bytes / 8 / 1024;
  staging_addr = tb.cfg.spad_bytes - staging_kib * 1024;
}

uint32_t MmSpace::spad_take(uint32_t bytes) {
  uint32_t addr = spad_next;
  spad_next = round_up(spad_next + bytes, std::max<uint32_t>(tb.cfg.line_bytes, 64));
  if (spad_next > staging_addr) tb.fatal("test operands do not fit below the staging region");
  return addr;
}

uint64_t MmSpace::mem_take(uint64_t bytes) {
  uint64_t addr = mem_next;
  mem_next = (mem_next + bytes + 64 + 4095) / 4096 * 4096;
  return addr;
}

uint64_t MmSpace::dest_take(uint64_t bytes) {
  uint64_t addr = dest_next;
  dest_next = (dest_next + bytes + 64 + 4095) / 4096 * 4096;
  return addr;
}

MmPlan MmSpace::plan(const MmShape& shape) {
  MmPlan plan;
  MatmulArgs& mm = plan.args;
  uint32_t line = tb.cfg.line_bytes;
  bool a_trans = shape.flags & kMmATrans;
  bool b_trans = shape.flags & kMmBTrans;
  mm.flags = shape.flags;
  mm.a_fmt = shape.a_fmt;
  mm.b_fmt = shape.b_fmt;
  mm.output = shape.output;
  mm.m = shape.m;
  mm.n = shape.n;
  mm.k = shape.k;
  mm.batch = shape.batch;
  mm.staging = (staging_addr / 64) | (staging_kib << 14);

  auto random_bytes = [&](uint64_t addr, uint64_t bytes) {
    if (shape.fill < 0) {
      tb.mem_random(addr, bytes);
      return;
    }
    std::vector<uint8_t> data(bytes, uint8_t(shape.fill));
    tb.mem_write(addr, data.data(), bytes);
  };

  // operand rows, strides and batch strides
  struct Side {
    bool memory;
    uint32_t rows;
    uint64_t row_bytes;
    uint64_t* addr;
    uint32_t* stride;
    uint32_t* batch_stride;
  };
  Side sides[3] = {
      {bool(shape.flags & kMmAMem), a_trans ? shape.k : shape.m,
       stored_bytes(shape.a_fmt, a_trans ? shape.m : shape.k), &mm.a_addr, &mm.a_stride,
       &mm.a_batch_stride},
      {bool(shape.flags & kMmBMem), b_trans ? shape.n : shape.k,
       stored_bytes(shape.b_fmt, b_trans ? shape.k : shape.n), &mm.b_addr, &mm.b_stride,
       &mm.b_batch_stride},
      {bool(shape.flags & kMmCMem), shape.m, uint64_t(shape.n) * out_bytes(shape.output & 0xF),
       &mm.c_addr, &mm.c_stride, &mm.c_batch_stride},
  };
  for (int side = 0; side < 3; side++) {
    Side& s = sides[side];
    uint64_t stride = s.memory ? s.row_bytes + (shape.unaligned ? tb.random(1, 9) : 0)
                               : round_up(uint32_t(s.row_bytes), line);
    uint64_t one = uint64_t(s.rows - 1) * stride + s.row_bytes;
    uint32_t batch_units = side == 0 && shape.shared_a ? 0 : units_of(one) + tb.random(0, 1);
    uint64_t extent = uint64_t(shape.batch - 1) * 64 * batch_units + one;
    *s.stride = uint32_t(stride);
    *s.batch_stride = batch_units;

    if (side == 2) {
      if (s.memory) {
        *s.addr = dest_take(extent) + (shape.unaligned ? tb.random(1, 63) : 0);
      } else {
        *s.addr = spad_take(uint32_t(extent));
        plan.c_mem = dest_take(extent);
        plan.stores.push_back(cmd_store_row(tag++, plan.c_mem, uint32_t(*s.addr), uint32_t(extent)));
      }
      if (s.memory) plan.c_mem = *s.addr;
      plan.c_bytes = extent;
      continue;
    }
    uint64_t source = mem_take(extent + 64) + (s.memory && shape.unaligned ? tb.random(1, 63) : 0);
    random_bytes(source, extent);
    if (s.memory) {
      *s.addr = source;
    } else {
      *s.addr = spad_take(uint32_t(extent));
      plan.loads.push_back(cmd_load_row(tag++, source, uint32_t(*s.addr), uint32_t(extent)));
    }
  }

  // block scales near one
  uint32_t blocks = (shape.k + kBlockK - 1) / kBlockK;
  auto scales = [&](uint32_t count, uint32_t* addr) {
    uint32_t bytes = count * blocks;
    std::vector<uint8_t> data(bytes);
    for (auto& byte : data) byte = uint8_t(tb.random(118, 136));
    uint64_t source = mem_take(bytes);
    tb.mem_write(source, data.data(), bytes);
    *addr = spad_take(bytes);
    plan.loads.push_back(cmd_load_row(tag++, source, *addr, bytes));
  };
  if (shape.flags & kMmAScaled) scales(shape.m, &mm.a_scale_addr);
  if (shape.flags & kMmBScaled) scales(shape.n, &mm.b_scale_addr);

  plan.matmul = cmd_matmul(tag++, mm);
  uint64_t passes = (shape.k + tb.cfg.rows - 1) / tb.cfg.rows;
  uint64_t n_tiles = (shape.n + tb.cfg.cols - 1) / tb.cfg.cols;
  uint64_t memory_bytes = 0;
  for (const Side& s : sides) memory_bytes += uint64_t(s.rows) * s.row_bytes;
  plan.work = ((std::max<uint64_t>(shape.m, 24) + tb.cfg.rows) * passes * n_tiles +
               4 * (memory_bytes / tb.cfg.bus_bytes + shape.m + shape.k)) *
              shape.batch;
  return plan;
}

std::vector<Cmd> mm_ring(const MmPlan& plan) {
  std::vector<Cmd> ring = plan.loads;
  ring.push_back(plan.matmul);
  ring.insert(ring.end(), plan.stores.begin(), plan.stores.end());
  return ring;
}

void mm_wait(Tb& tb, uint64_t max_cycles) {
  tb.run_model();
  uint64_t start = tb.cycle;
  while (!tb.model.halted() && tb.cycle - start < max_cycles) {
    uint32_t status = tb.read_reg(reg::kStatus);
    if (status & reg::kStatusHalted) {
      // stop at once rather than wait out the cycle bound of a long matmul
      tb.compare_with_model();
      tb.fatal("engine halted with cause " + cause_name(uint8_t(tb.read_reg(reg::kErrCause))) +
               " at slot " + std::to_string(tb.read_reg(reg::kErrIndex)) +
               " where the model runs on");
    }
    if (!(status & reg::kStatusBusy) && tb.read_reg(reg::kRingHead) == tb.model.head()) break;
    tb.tick(tb.random(10, 60));
  }
  tb.wait_idle(max_cycles);
}

void mm_run(Tb& tb, const std::vector<Cmd>& ring, uint64_t work) {
  tb.model.full_matmul = true;
  uint32_t room = tb.slots - 8;
  for (size_t first = 0; first < ring.size(); first += room) {
    size_t last = std::min(ring.size(), first + room);
    tb.submit(std::vector<Cmd>(ring.begin() + first, ring.begin() + last));
    mm_wait(tb, budget(work) + 400 * tb.axi.cfg.max_latency);
  }
  tb.compare_with_model();
}

std::string mm_text(const MmShape& shape) {
  char text[160];
  std::snprintf(text, sizeof text, "flags=0x%02x fmt=%u,%u out=0x%02x M=%u N=%u K=%u batch=%u",
                shape.flags, shape.a_fmt, shape.b_fmt, shape.output, shape.m, shape.n, shape.k,
                shape.batch);
  return text;
}

MmShape mm_shape(uint8_t flags, uint8_t a_fmt, uint8_t b_fmt, uint32_t m, uint32_t n, uint32_t k) {
  MmShape shape;
  shape.flags = flags;
  shape.a_fmt = a_fmt;
  shape.b_fmt = b_fmt;
  shape.output = is_fp_format(a_fmt) ? kOutFp32 : kOutInt32;
  shape.m = m;
  shape.n = n;
  shape.k = k;
  return shape;
}

namespace {

void run_shapes(Tb& tb, const std::vector<MmShape>& shapes) {
  start_engine(tb);
  MmSpace space(tb);
  for (const MmShape& shape : shapes) {
    space.rewind();
    MmPlan plan = space.plan(shape);
    int errors = tb.errors();
    mm_run(tb, mm_ring(plan), plan.work);
    if (tb.errors() != errors) tb.note("failing matmul " + mm_text(shape));
  }
  tb.note(std::to_string(shapes.size()) + " matmuls");
}

// transposes on every placement of the transposed operand, scaled where the format allows
void transpose_set(Tb& tb, uint8_t a_fmt, uint8_t b_fmt) {
  uint32_t r = tb.cfg.rows;
  uint32_t c = tb.cfg.cols;
  bool fp = is_fp_format(a_fmt);
  std::vector<MmShape> shapes;
  for (uint8_t trans : {kMmATrans, kMmBTrans, uint8_t(kMmATrans | kMmBTrans)}) {
    for (uint8_t place : {uint8_t(0), kMmAMem, kMmBMem, uint8_t(kMmAMem | kMmBMem | kMmCMem)}) {
      uint8_t scaled = fp ? uint8_t(tb.random(0, 3) << 5) : 0;
      shapes.push_back(mm_shape(trans | place | scaled, a_fmt, b_fmt, r + 3, c + 5, 2 * r + 7));
    }
    shapes.push_back(mm_shape(trans, a_fmt, b_fmt, 1, 1, 1));
    shapes.push_back(mm_shape(trans, a_fmt, b_fmt, 2 * r + 1, 2 * c - 1, 64 + 1));
    MmShape odd = mm_shape(trans | kMmAMem | kMmBMem, a_fmt, b_fmt, 3, c - 1, 33);
    odd.unaligned = true;
    shapes.push_back(odd);
  }
  run_shapes(tb, shapes);
}

}  // namespace

JM_TEST(mm_placements) {
  uint32_t r = tb.cfg.rows;
  uint32_t c = tb.cfg.cols;
  std::vector<MmShape> shapes;
  for (uint8_t place = 0; place < 8; place++) {
    shapes.push_back(mm_shape(place, 0, 1, r + 3, c + 1, 2 * r + 5));
    shapes.push_back(mm_shape(place, kFmtE4m3, kFmtE5m2, 2 * r - 1, 2 * c + 3, r + 1));
    MmShape odd = mm_shape(place, 1, 0, r - 1, 3 * c, 40);
    odd.unaligned = true;
    odd.output = kOutInt8;
    shapes.push_back(odd);
  }
  run_shapes(tb, shapes);
}

JM_TEST(mm_batch) {
  uint32_t r = tb.cfg.rows;
  uint32_t c = tb.cfg.cols;
  std::vector<MmShape> shapes;
  for (uint32_t batch = 1; batch <= 4; batch++) {
    for (uint8_t place : {uint8_t(0), uint8_t(kMmAMem | kMmCMem), uint8_t(kMmBMem), uint8_t(7)}) {
      MmShape shape = mm_shape(place, 0, 0, r + 2, c + 3, r + 9);
      shape.batch = batch;
      shape.shared_a = batch == 3;
      shapes.push_back(shape);
    }
    MmShape fp = mm_shape(kMmATrans | kMmBMem, kFmtE2m1, kFmtE2m1, 5, c, 2 * r + 1);
    fp.batch = batch;
    shapes.push_back(fp);
  }
  run_shapes(tb, shapes);
}

JM_TEST(mm_trans_int) {
  transpose_set(tb, kFmtInt8, kFmtInt8);
  MmSpace space(tb);
  MmPlan plan = space.plan(mm_shape(kMmATrans | kMmBTrans, kFmtUint8, kFmtInt8, 7, 9, 70));
  mm_run(tb, mm_ring(plan), plan.work);
}

JM_TEST(mm_trans_fp8) {
  transpose_set(tb, kFmtE4m3, kFmtE5m2);
  MmSpace space(tb);
  MmPlan plan = space.plan(mm_shape(kMmATrans | kMmBTrans | kMmAScaled | kMmBScaled, kFmtE5m2,
                                    kFmtE4m3, 9, 7, 96));
  mm_run(tb, mm_ring(plan), plan.work);
}

JM_TEST(mm_trans_e2m1) { transpose_set(tb, kFmtE2m1, kFmtE2m1); }

// long latency with reordering across IDs and backpressure on every channel
JM_TEST(mm_mem_slow_memory) {
  tb.axi.cfg.max_latency = 200;
  tb.axi.cfg.reorder = true;
  tb.axi.cfg.arready_rate = 0.4;
  tb.axi.cfg.awready_rate = 0.4;
  tb.axi.cfg.wready_rate = 0.5;
  tb.axi.cfg.rvalid_rate = 0.5;
  tb.axi.cfg.bvalid_rate = 0.5;
  uint32_t r = tb.cfg.rows;
  uint32_t c = tb.cfg.cols;
  std::vector<MmShape> shapes;
  for (uint8_t place : {uint8_t(1), uint8_t(2), uint8_t(4), uint8_t(7)}) {
    shapes.push_back(mm_shape(place, 0, 1, 3 * r + 1, 2 * c + 1, 3 * r));
    shapes.push_back(mm_shape(place | kMmATrans, kFmtE4m3, kFmtE4m3, 2 * r, c + 1, 2 * r + 3));
    MmShape batched = mm_shape(place | kMmBTrans, kFmtE2m1, kFmtE2m1, r, c, 4 * r);
    batched.batch = 3;
    shapes.push_back(batched);
  }
  run_shapes(tb, shapes);
}

// u8 x u8 at K = 65,536 with every element 255 sums to 0xFE010000, with A and B in memory
JM_TEST(mm_dr7_u8_mem) {
  start_engine(tb);
  MmSpace space(tb, tb.cfg.spad_bytes / 4 / 1024);
  const uint32_t k = 65536;
  struct Case {
    uint8_t flags;
    uint8_t output;
  };
  const Case cases[] = {{kMmAMem | kMmBMem | kMmCMem, kOutInt32},
                        {kMmAMem | kMmBMem | kMmBTrans, kOutInt8},
                        {kMmAMem | kMmBMem | kMmCMem | kMmBTrans, kOutFp32},
                        {kMmAMem | kMmATrans | kMmBMem | kMmCMem, kOutInt8}};
  const uint32_t expected[] = {0xFE010000u, 0x7F, 0x4F7E0100u, 0x7F};
  for (int i = 0; i < 4; i++) {
    space.rewind();
    MmShape shape = mm_shape(cases[i].flags, kFmtUint8, kFmtUint8, 2, 2, k);
    shape.output = cases[i].output;
    shape.fill = 255;
    MmPlan plan = space.plan(shape);
    mm_run(tb, mm_ring(plan), plan.work);

    uint64_t result = plan.c_mem;
    uint32_t size = out_bytes(cases[i].output);
    uint32_t got = size == 4 ? tb.axi.mem.read32(result) : tb.axi.mem.read8(result);
    tb.check(got == expected[i], mm_text(shape) + " gives " + hex(got) + ", expected " +
                                     hex(expected[i]));
  }
}

}  // namespace jm
