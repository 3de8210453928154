#include "jm_model.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

#include "jm_model_cvt.h"
#include "jm_model_fp.h"

namespace jm {

namespace {

uint64_t field(const uint8_t* bytes, int offset, int size) {
  uint64_t value = 0;
  for (int i = 0; i < size; i++) value |= uint64_t(bytes[offset + i]) << (8 * i);
  return value;
}

bool any_set(const uint8_t* bytes, int first, int last) {
  for (int i = first; i <= last; i++)
    if (bytes[i] != 0) return true;
  return false;
}

uint32_t merge(uint32_t old_value, uint32_t value, uint8_t strobe) {
  uint32_t byte_mask = 0;
  for (int i = 0; i < 4; i++)
    if (strobe & (1 << i)) byte_mask |= 0xFFu << (8 * i);
  return (old_value & ~byte_mask) | (value & byte_mask);
}

constexpr uint64_t kAddrLimit = 1ull << 48;

struct DmaFields {
  uint32_t row_bytes;
  uint64_t mem_addr;
  uint32_t spad_addr;
  uint32_t count1;
  uint32_t count2;
  uint32_t mem_stride1;
  uint32_t mem_stride2;
  uint32_t spad_stride1;
  uint32_t spad_stride2;
};

DmaFields dma_fields(const uint8_t* bytes) {
  DmaFields f;
  f.row_bytes = uint32_t(field(bytes, 4, 4));
  f.mem_addr = field(bytes, 8, 8);
  f.spad_addr = uint32_t(field(bytes, 16, 4));
  f.count1 = uint32_t(field(bytes, 20, 2));
  f.count2 = uint32_t(field(bytes, 22, 2));
  f.mem_stride1 = uint32_t(field(bytes, 24, 4));
  f.mem_stride2 = uint32_t(field(bytes, 28, 4));
  f.spad_stride1 = uint32_t(field(bytes, 32, 4));
  f.spad_stride2 = uint32_t(field(bytes, 36, 4));
  return f;
}

struct MatmulFields {
  uint8_t flags;
  uint8_t a_fmt;
  uint8_t b_fmt;
  uint8_t out_fmt;
  uint8_t output;
  uint8_t function;
  uint32_t m;
  uint32_t n;
  uint32_t k;
  uint32_t batch;
  uint64_t a_addr;
  uint64_t b_addr;
  uint64_t c_addr;
  uint32_t a_stride;
  uint32_t b_stride;
  uint32_t c_stride;
  uint32_t a_scale_addr;
  uint32_t b_scale_addr;
  uint64_t a_batch_bytes;
  uint64_t b_batch_bytes;
  uint64_t c_batch_bytes;
  uint64_t staging_addr;
  uint64_t staging_bytes;
};

MatmulFields matmul_fields(const uint8_t* bytes) {
  MatmulFields f;
  f.flags = bytes[1];
  f.a_fmt = bytes[4] & 0xF;
  f.b_fmt = bytes[4] >> 4;
  f.output = bytes[5];
  f.out_fmt = bytes[5] & 0xF;
  f.function = bytes[6];
  f.m = uint32_t(field(bytes, 8, 2)) + 1;
  f.n = uint32_t(field(bytes, 10, 2)) + 1;
  f.k = uint32_t(field(bytes, 12, 2)) + 1;
  f.batch = uint32_t(field(bytes, 14, 2)) + 1;
  f.a_addr = field(bytes, 16, 6);
  f.b_addr = field(bytes, 22, 6);
  f.c_addr = field(bytes, 28, 6);
  f.a_stride = uint32_t(field(bytes, 34, 3));
  f.b_stride = uint32_t(field(bytes, 37, 3));
  f.c_stride = uint32_t(field(bytes, 40, 3));
  f.a_scale_addr = uint32_t(field(bytes, 52, 3));
  f.b_scale_addr = uint32_t(field(bytes, 55, 3));
  f.a_batch_bytes = 64 * field(bytes, 43, 3);
  f.b_batch_bytes = 64 * field(bytes, 46, 3);
  f.c_batch_bytes = 64 * field(bytes, 49, 3);
  uint32_t staging = uint32_t(field(bytes, 61, 3));
  f.staging_addr = 64ull * (staging & 0x3FFF);
  f.staging_bytes = 1024ull * (staging >> 14);
  return f;
}

constexpr uint8_t kFlagAMem = 0x01;
constexpr uint8_t kFlagBMem = 0x02;
constexpr uint8_t kFlagCMem = 0x04;
constexpr uint8_t kFlagATrans = 0x08;
constexpr uint8_t kFlagBTrans = 0x10;
constexpr uint8_t kFlagAScaled = 0x20;
constexpr uint8_t kFlagBScaled = 0x40;
constexpr uint8_t kFlagsMem = kFlagAMem | kFlagBMem | kFlagCMem;

bool legal_pair(uint8_t a_fmt, uint8_t b_fmt) {
  if (a_fmt <= kFmtUint8) return b_fmt <= kFmtUint8;
  if (a_fmt == kFmtE2m1) return b_fmt == kFmtE2m1;
  return b_fmt == kFmtE4m3 || b_fmt == kFmtE5m2;
}

// bytes of one stored row of count elements
uint64_t stored_row(uint8_t format, uint32_t count) {
  return format == kFmtE2m1 ? (uint64_t(count) + 1) / 2 : count;
}

const uint32_t kOutBytes[6] = {4, 4, 2, 1, 1, 1};

// stored rows of one operand in one batch
struct Operand {
  bool memory;
  uint64_t base;
  uint64_t batch_bytes;
  uint32_t stride;
  uint32_t rows;
  uint64_t row_bytes;

  uint64_t start(uint32_t batch) const { return base + batch_bytes * batch; }
  uint64_t row(uint32_t batch, uint32_t index) const { return start(batch) + uint64_t(index) * stride; }
  uint64_t end(uint32_t batch) const { return row(batch, rows - 1) + row_bytes; }
};

// A, B and C in that order
std::vector<Operand> matmul_operands(const MatmulFields& f) {
  bool a_trans = f.flags & kFlagATrans;
  bool b_trans = f.flags & kFlagBTrans;
  uint8_t out_fmt = f.out_fmt < 6 ? f.out_fmt : 0;
  return {
      {bool(f.flags & kFlagAMem), f.a_addr, f.a_batch_bytes, f.a_stride, a_trans ? f.k : f.m,
       stored_row(f.a_fmt, a_trans ? f.m : f.k)},
      {bool(f.flags & kFlagBMem), f.b_addr, f.b_batch_bytes, f.b_stride, b_trans ? f.n : f.k,
       stored_row(f.b_fmt, b_trans ? f.k : f.n)},
      {bool(f.flags & kFlagCMem), f.c_addr, f.c_batch_bytes, f.c_stride, f.m,
       uint64_t(f.n) * kOutBytes[out_fmt]},
  };
}

// bytes of the staging buffers for tile height t and group g, each buffer held twice
uint64_t staging_need(const MatmulFields& f, const BuildCfg& cfg, uint64_t t, uint64_t g) {
  bool fp8 = f.a_fmt == kFmtE4m3 || f.a_fmt == kFmtE5m2;
  bool split = fp8 && cfg.build == 1;
  uint64_t k_pass = f.a_fmt == kFmtE2m1 || split ? 2 * cfg.rows : cfg.rows;
  uint64_t n_tile = split ? cfg.cols / 2 : cfg.cols;
  uint64_t line = cfg.line_bytes;
  auto row = [&](uint8_t format, uint64_t count) {
    return std::max(format == kFmtE2m1 ? count / 2 : count, line);
  };
  uint64_t group = g * k_pass;
  uint64_t bytes = 0;
  if (f.flags & kFlagAMem)
    bytes += f.flags & kFlagATrans ? group * row(f.a_fmt, t) : t * row(f.a_fmt, group);
  if (f.flags & kFlagBMem)
    bytes += f.flags & kFlagBTrans ? n_tile * row(f.b_fmt, group) : group * row(f.b_fmt, n_tile);
  if (f.flags & kFlagCMem) bytes += t * std::max<uint64_t>(n_tile * kOutBytes[f.out_fmt], line);
  return 2 * bytes;
}

}  // namespace

BuildCfg BuildCfg::make(int build) {
  if (build == 0) return BuildCfg{0, 64, 64, 16, 1u << 20, 64, 64};
  return BuildCfg{1, 16, 16, 4, 1u << 18, 32, 16};
}

std::string cause_name(uint8_t cause) {
  static const char* names[] = {"NONE",         "OPCODE",       "FIELD",         "RANGE",
                                "READ_SLVERR",  "READ_DECERR",  "WRITE_SLVERR",  "WRITE_DECERR",
                                "FETCH_SLVERR", "FETCH_DECERR", "RECORD_SLVERR", "RECORD_DECERR"};
  if (cause < 12) return names[cause];
  return "cause" + std::to_string(cause);
}

std::string status_name(uint8_t status) {
  static const char* names[] = {"DONE", "FAILED", "CANCELLED", "ABORTED"};
  if (status < 4) return names[status];
  return "status" + std::to_string(status);
}

std::string decode_command(const uint8_t* bytes) {
  char text[320];
  uint16_t tag = uint16_t(field(bytes, 2, 2));
  switch (bytes[0]) {
    case kOpLoad:
    case kOpStore: {
      DmaFields f = dma_fields(bytes);
      std::snprintf(text, sizeof text,
                    "%s tag=%u flags=0x%x row_bytes=%u mem=0x%llx spad=0x%x count1=%u count2=%u "
                    "mem_stride=%u,%u spad_stride=%u,%u",
                    bytes[0] == kOpLoad ? "load" : "store", tag, bytes[1], f.row_bytes,
                    (unsigned long long)f.mem_addr, f.spad_addr, f.count1, f.count2, f.mem_stride1,
                    f.mem_stride2, f.spad_stride1, f.spad_stride2);
      break;
    }
    case kOpMatmul: {
      MatmulFields f = matmul_fields(bytes);
      std::snprintf(text, sizeof text,
                    "matmul tag=%u flags=0x%02x fmt=%u,%u out=0x%02x func=0x%02x M=%u N=%u K=%u "
                    "batch=%u a=0x%llx/%u b=0x%llx/%u c=0x%llx/%u",
                    tag, f.flags, f.a_fmt, f.b_fmt, f.output, f.function, f.m, f.n, f.k, f.batch,
                    (unsigned long long)f.a_addr, f.a_stride, (unsigned long long)f.b_addr,
                    f.b_stride, (unsigned long long)f.c_addr, f.c_stride);
      break;
    }
    case kOpWait:
    case kOpSignal:
      std::snprintf(text, sizeof text, "%s tag=%u flags=0x%x sem=%u value=%u mem=0x%llx",
                    bytes[0] == kOpWait ? "wait" : "signal", tag, bytes[1], bytes[4],
                    uint32_t(field(bytes, 8, 4)), (unsigned long long)field(bytes, 16, 8));
      break;
    case kOpFence:
      std::snprintf(text, sizeof text, "fence tag=%u", tag);
      break;
    case kOpInterrupt:
      std::snprintf(text, sizeof text, "interrupt tag=%u vector=%u", tag, bytes[4]);
      break;
    case kOpPost:
      std::snprintf(text, sizeof text, "post-process tag=%u flags=0x%x", tag, bytes[1]);
      break;
    default:
      std::snprintf(text, sizeof text, "opcode %u tag=%u", bytes[0], tag);
      break;
  }
  std::string result = text;
  int nonzero_reserved = 0;
  for (int i = 40; i < 64; i++) nonzero_reserved += bytes[i] != 0;
  if (nonzero_reserved && bytes[0] != kOpMatmul) result += " (bytes 40-63 not zero)";
  return result;
}

Model::Model(const BuildCfg& build_cfg)
    : cfg(build_cfg),
      spad(build_cfg.spad_bytes, 0),
      spad_undefined(build_cfg.spad_bytes, 1) {}

void Model::reset() {
  ctrl_ = 0;
  enable_ = false;
  halted_ = false;
  blocked_ = false;
  aborting_ = false;
  abort_latched_ = false;
  ring_base_ = 0;
  ring_size_ = 1;
  head_ = 0;
  tail_ = 0;
  cq_base_ = 0;
  retired_ = 0;
  err_cause_ = 0;
  err_index_ = 0;
  err_addr_known_ = true;
  int_status_ = 0;
  int_enable_ = 0;
  for (auto& sem : sem_) sem = 0;
  std::fill(spad_undefined.begin(), spad_undefined.end(), 1);
  clear_accesses();
}

bool Model::reg_defined(uint32_t offset) const {
  if (offset & 3) return false;
  if (offset <= reg::kStatus) return true;
  if (offset >= reg::kRingBaseLo && offset <= reg::kIntEnable) return true;
  if (offset >= reg::kCyclesLo && offset <= reg::kActiveHi) return true;
  return offset >= reg::kSem0 && offset < reg::kSem0 + 64;
}

uint32_t Model::reg_read(uint32_t offset) const {
  switch (offset) {
    case reg::kId:
      return 0x4A4D5855;
    case reg::kVersion:
      return 0x00010000;
    case reg::kConfig0:
      return cfg.config0();
    case reg::kConfig1:
      return cfg.config1();
    case reg::kCtrl:
      return enable_ ? reg::kCtrlEnable : 0;
    case reg::kStatus:
      return (blocked_ ? reg::kStatusBusy : 0) | (halted_ ? reg::kStatusHalted : 0);
    case reg::kRingBaseLo:
      return uint32_t(ring_base_) & ~0x3Fu;
    case reg::kRingBaseHi:
      return uint32_t(ring_base_ >> 32) & 0xFFFF;
    case reg::kRingSize:
      return ring_size_;
    case reg::kRingHead:
      return head_;
    case reg::kRingTail:
      return tail_;
    case reg::kCqBaseLo:
      return uint32_t(cq_base_) & ~0x7u;
    case reg::kCqBaseHi:
      return uint32_t(cq_base_ >> 32) & 0xFFFF;
    case reg::kRetired:
      return retired_;
    case reg::kErrCause:
      return err_cause_;
    case reg::kErrIndex:
      return err_index_;
    case reg::kIntStatus:
      return int_status_;
    case reg::kIntEnable:
      return int_enable_;
    default:
      break;
  }
  if (offset >= reg::kSem0 && offset < reg::kSem0 + 64) return sem_[(offset - reg::kSem0) / 4];
  return 0;
}

uint8_t Model::reg_write(uint32_t offset, uint32_t value, uint8_t strobe) {
  if (!reg_defined(offset)) return kSlverr;
  bool disabled_only = offset == reg::kRingBaseLo || offset == reg::kRingBaseHi ||
                       offset == reg::kRingSize || offset == reg::kCqBaseLo ||
                       offset == reg::kCqBaseHi;
  if (disabled_only && enable_) return kSlverr;
  bool idle_only = offset == reg::kRingHead || offset == reg::kRingSize;
  if (idle_only && (enable_ || blocked_)) return kSlverr;

  switch (offset) {
    case reg::kCtrl: {
      if (!(strobe & 1)) return kOkay;
      bool was_enabled = enable_;
      enable_ = value & reg::kCtrlEnable;
      (void)was_enabled;
      // The model writes the records of an abort at the ABORT write, but a CLEAR_ERROR written
      // while the abort still runs comes before the response of an ABORTED record that fails,
      // so the error of that record stands.
      if ((value & reg::kCtrlClearError) && !(aborting_ && abort_latched_)) {
        halted_ = false;
        err_cause_ = 0;
        err_index_ = 0;
        err_addr_known_ = true;
      }
      if (value & reg::kCtrlAbort) {
        abort();
        aborting_ = true;
      }
      return kOkay;
    }
    case reg::kRingBaseLo:
      ring_base_ = (ring_base_ & ~0xFFFFFFFFull) | (merge(uint32_t(ring_base_), value, strobe) & ~0x3Fu);
      return kOkay;
    case reg::kRingBaseHi:
      ring_base_ = (ring_base_ & 0xFFFFFFFFull) |
                   (uint64_t(merge(uint32_t(ring_base_ >> 32), value, strobe) & 0xFFFF) << 32);
      return kOkay;
    case reg::kRingSize: {
      uint32_t size = merge(ring_size_, value, strobe);
      if (size < 1 || size > 16) return kSlverr;
      ring_size_ = size;
      head_ &= mask();
      tail_ &= mask();
      return kOkay;
    }
    case reg::kRingHead:
      head_ = merge(head_, value, strobe) & 0xFFFF & mask();
      return kOkay;
    case reg::kRingTail:
      tail_ = merge(tail_, value, strobe) & mask();
      return kOkay;
    case reg::kCqBaseLo:
      cq_base_ = (cq_base_ & ~0xFFFFFFFFull) | (merge(uint32_t(cq_base_), value, strobe) & ~0x7u);
      return kOkay;
    case reg::kCqBaseHi:
      cq_base_ = (cq_base_ & 0xFFFFFFFFull) |
                 (uint64_t(merge(uint32_t(cq_base_ >> 32), value, strobe) & 0xFFFF) << 32);
      return kOkay;
    case reg::kIntStatus:
      int_status_ &= ~merge(0, value, strobe);
      return kOkay;
    case reg::kIntEnable:
      int_enable_ = merge(int_enable_, value, strobe) & 0x3FF;
      return kOkay;
    default:
      break;
  }
  if (offset >= reg::kSem0 && offset < reg::kSem0 + 64) {
    uint32_t& sem = sem_[(offset - reg::kSem0) / 4];
    sem = merge(sem, value, strobe);
    return kOkay;
  }
  // read-only register: ignored, OKAY
  return kOkay;
}

bool Model::error_hit(uint64_t addr, uint64_t bytes, uint8_t id, uint8_t* resp) const {
  for (const auto& range : errors) {
    if (range.id != id) continue;
    if (addr < range.high && addr + bytes > range.low) {
      *resp = range.resp;
      return true;
    }
  }
  return false;
}

void Model::latch_error(uint8_t cause, uint32_t index, bool addr_known) {
  err_cause_ = cause;
  err_index_ = index;
  err_addr_known_ = addr_known;
  halted_ = true;
  int_status_ |= reg::kIntErrorHalt;
}

bool Model::write_record(uint32_t slot, uint16_t tag, uint8_t status, uint8_t cause) {
  uint64_t addr = cq_base_ + 8ull * slot;
  uint8_t resp = 0;
  if (error_hit(addr, 8, kIdRecord, &resp)) {
    latch_error(resp == kSlverr ? kCauseRecordSlverr : kCauseRecordDecerr, slot, false);
    // younger commands may have run before the record failed, so their results are unknown
    for (uint32_t younger = (slot + 1) & mask(); younger != tail_; younger = (younger + 1) & mask()) {
      uint8_t bytes[64];
      mem.read(ring_base_ + 64ull * younger, bytes, 64);
      mark_destination_undefined(bytes);
    }
    // the records of up to three later commands may already be in flight and may land
    uint32_t later = (slot + 1) & mask();
    for (int i = 0; i < kRecordsInFlight - 1 && later != tail_; i++, later = (later + 1) & mask())
      mem_undefined.fill(cq_base_ + 8ull * later, 1, 8);
    return false;
  }
  uint8_t bytes[8] = {uint8_t(slot), uint8_t(slot >> 8), uint8_t(tag), uint8_t(tag >> 8),
                      status,        cause,             0,            0};
  mem.write(addr, bytes, 8);
  mem_undefined.fill(addr, 0, 8);
  records.push_back(Record{uint16_t(slot), tag, status, cause});
  head_ = (slot + 1) & mask();
  retired_++;
  return true;
}

void Model::fail(uint32_t slot, uint16_t tag, uint8_t cause) {
  bool axi_cause = cause >= kCauseReadSlverr;
  uint32_t tail_at_error = tail_;
  if (!write_record(slot, tag, kFailed, cause)) return;
  for (uint32_t younger = (slot + 1) & mask(); younger != tail_at_error;
       younger = (younger + 1) & mask()) {
    uint8_t bytes[64];
    mem.read(ring_base_ + 64ull * younger, bytes, 64);
    mark_destination_undefined(bytes);
    track_memory(younger, bytes);
    if (!write_record(younger, 0, kCancelled, 0)) return;
  }
  latch_error(cause, slot, !axi_cause);
}

void Model::abort() {
  blocked_ = false;
  abort_latched_ = false;
  while (head_ != tail_) {
    uint8_t bytes[64];
    mem.read(ring_base_ + 64ull * head_, bytes, 64);
    mark_destination_undefined(bytes);
    track_memory(head_, bytes);
    if (!write_record(head_, 0, kAborted, 0)) {
      abort_latched_ = true;
      break;
    }
  }
  clear_accesses();
  int_status_ |= reg::kIntAbortDone;
}

void Model::fail_head(uint8_t cause) {
  uint8_t bytes[64];
  mem.read(ring_base_ + 64ull * head_, bytes, 64);
  uint16_t tag = uint16_t(field(bytes, 2, 2));
  mark_destination_undefined(bytes);
  bool fetched = cause < kCauseFetchSlverr || cause > kCauseFetchDecerr;
  if (fetched) track_memory(head_, bytes);
  fail(head_, fetched ? tag : 0, cause);
  if (halted_ || head_ == tail_) clear_accesses();
}

void Model::run() {
  run_ring();
  // a drained ring orders everything before it against everything after it
  if (halted_ || head_ == tail_) clear_accesses();
}

void Model::add_access(uint32_t slot, uint64_t low, uint64_t high, bool write) {
  if (low >= high) return;
  auto it = epoch_accesses_.lower_bound(low > longest_access_ ? low - longest_access_ : 0);
  for (; it != epoch_accesses_.end() && it->first < high; ++it) {
    const MemAccess& other = it->second;
    if (other.slot == slot || !(other.write || write) || other.high <= low) continue;
    char text[120];
    std::snprintf(text, sizeof text, "slots %u and %u meet on memory at 0x%llx", other.slot, slot,
                  (unsigned long long)std::max(low, other.low));
    if (memory_hazards.size() < 16) memory_hazards.push_back(text);
    return;
  }
  epoch_accesses_.emplace(low, MemAccess{low, high, slot, write});
  longest_access_ = std::max(longest_access_, high - low);
}

void Model::track_memory(uint32_t slot, const uint8_t* bytes) {
  uint8_t opcode = bytes[0];
  if (opcode == kOpFence || opcode == kOpInterrupt || opcode == kOpSignal) clear_accesses();
  if ((opcode == kOpLoad || opcode == kOpStore) && check_dma(bytes) == kCauseNone) {
    DmaFields f = dma_fields(bytes);
    bool write = opcode == kOpStore;
    // many rows are taken as their bounding range
    if (uint64_t(f.count1) * f.count2 > 4096) {
      add_access(slot, f.mem_addr,
                 f.mem_addr + uint64_t(f.count2 - 1) * f.mem_stride2 +
                     uint64_t(f.count1 - 1) * f.mem_stride1 + f.row_bytes,
                 write);
      return;
    }
    for (uint32_t i2 = 0; i2 < f.count2; i2++) {
      for (uint32_t i1 = 0; i1 < f.count1; i1++) {
        uint64_t row = f.mem_addr + uint64_t(i2) * f.mem_stride2 + uint64_t(i1) * f.mem_stride1;
        add_access(slot, row, row + f.row_bytes, write);
      }
    }
  } else if (opcode == kOpMatmul && check_matmul(bytes) == kCauseNone) {
    MatmulFields f = matmul_fields(bytes);
    auto operands = matmul_operands(f);
    for (uint32_t batch = 0; batch < f.batch; batch++)
      for (int side = 0; side < 3; side++)
        if (operands[side].memory)
          add_access(slot, operands[side].start(batch), operands[side].end(batch), side == 2);
  } else if (opcode == kOpSignal && (bytes[1] & 1) && check_sync(bytes) == kCauseNone) {
    uint64_t addr = field(bytes, 16, 8);
    add_access(slot, addr, addr + 4, true);
  }
}

void Model::run_ring() {
  while (enable_ && !halted_ && head_ != tail_) {
    if (retire_limit_ == 0) return;
    uint32_t slot = head_;
    uint64_t slot_addr = ring_base_ + 64ull * slot;
    uint8_t bytes[64];
    mem.read(slot_addr, bytes, 64);
    uint16_t tag = uint16_t(field(bytes, 2, 2));

    uint8_t resp = 0;
    if (error_hit(slot_addr, 64, kIdFetch, &resp)) {
      // The record carries the tag when the beat that holds it arrived. Otherwise the tag bytes
      // of the record are undefined.
      uint8_t tag_resp = 0;
      bool tag_lost = error_hit(slot_addr, cfg.bus_bytes, kIdFetch, &tag_resp);
      fail(slot, tag_lost ? 0 : tag, resp == kSlverr ? kCauseFetchSlverr : kCauseFetchDecerr);
      if (tag_lost) mem_undefined.fill(cq_base_ + 8ull * slot + 2, 1, 2);
      return;
    }

    uint8_t cause = kCauseNone;
    bool done = execute(slot, bytes, &cause);
    if (!blocked_) track_memory(slot, bytes);
    if (!done) {
      if (blocked_) return;
      mark_destination_undefined(bytes);
      fail(slot, tag, cause);
      return;
    }
    if (!write_record(slot, tag, kDone, 0)) return;
    if (retire_limit_ > 0) retire_limit_--;
  }
}

uint8_t Model::check_dma(const uint8_t* bytes) const {
  DmaFields f = dma_fields(bytes);
  if (bytes[1] != 0 || any_set(bytes, 40, 63)) return kCauseField;
  if (f.row_bytes < 1 || f.row_bytes > cfg.spad_bytes) return kCauseField;
  if (f.mem_addr >= kAddrLimit) return kCauseField;
  if (f.count1 < 1 || f.count2 < 1) return kCauseField;
  if (f.spad_stride1 >= cfg.spad_bytes || f.spad_stride2 >= cfg.spad_bytes) return kCauseField;
  uint64_t mem_end = f.mem_addr + uint64_t(f.count2 - 1) * f.mem_stride2 +
                     uint64_t(f.count1 - 1) * f.mem_stride1 + f.row_bytes;
  if (mem_end > kAddrLimit) return kCauseField;
  uint64_t spad_end = uint64_t(f.spad_addr) + uint64_t(f.count2 - 1) * f.spad_stride2 +
                      uint64_t(f.count1 - 1) * f.spad_stride1 + f.row_bytes;
  if (spad_end > cfg.spad_bytes) return kCauseRange;
  return kCauseNone;
}

uint8_t Model::check_matmul(const uint8_t* bytes) const {
  MatmulFields f = matmul_fields(bytes);
  if ((f.flags & 0x80) || (f.output & 0x80) || (f.function & 0xF0) || bytes[7] != 0)
    return kCauseField;
  if (f.a_fmt > 4 || f.b_fmt > 4 || f.out_fmt > 5) return kCauseField;
  if (!legal_pair(f.a_fmt, f.b_fmt)) return kCauseField;
  bool fp = is_fp_format(f.a_fmt);
  if (!fp && (f.flags & (kFlagAScaled | kFlagBScaled))) return kCauseField;
  if (fp && f.out_fmt == 0) return kCauseField;

  // what the design as built supports
  if (!full_matmul && (f.flags & (kFlagATrans | kFlagBTrans))) return kCauseField;
  if (!conversion_built && (f.out_fmt != (fp ? 1 : 0) || (f.output & 0x60) || f.function != 0))
    return kCauseField;
  if (check_matmul_output(bytes, false)) return kCauseField;

  // field rules
  auto operands = matmul_operands(f);
  uint32_t last = f.batch - 1;
  uint64_t line = cfg.line_bytes;
  for (const Operand& op : operands) {
    if (op.memory) {
      if (op.end(last) > kAddrLimit) return kCauseField;
      continue;
    }
    if (op.base % line || op.stride % line || op.stride < op.row_bytes) return kCauseField;
  }

  // staging region at least the buffers of the smallest tile, sharing no byte with a scratchpad
  // operand over all its batches, its scales or its vectors
  bool staged = f.flags & kFlagsMem;
  uint64_t blocks = (f.k + kBlockK - 1) / kBlockK;
  if (staged) {
    uint64_t t_min = cfg.build == 0 ? 64 : 32;
    if (f.staging_bytes < staging_need(f, cfg, t_min, 1)) return kCauseField;
    uint64_t low = f.staging_addr;
    uint64_t high = f.staging_addr + f.staging_bytes;
    auto overlaps = [&](uint64_t start, uint64_t end) { return start < high && end > low; };
    for (const Operand& op : operands)
      if (!op.memory && overlaps(op.start(0), op.end(last))) return kCauseField;
    if ((f.flags & kFlagAScaled) && overlaps(f.a_scale_addr, f.a_scale_addr + f.m * blocks))
      return kCauseField;
    if ((f.flags & kFlagBScaled) && overlaps(f.b_scale_addr, f.b_scale_addr + f.n * blocks))
      return kCauseField;
    bool scale = f.output & 0x20;
    bool bias = f.output & 0x40;
    if (scale || bias) {
      uint64_t vec = field(bytes, 58, 3);
      uint64_t vec_end = vec + (scale ? 4ull * f.n : 0);
      if (bias) vec_end = (vec_end + line - 1) / line * line + 4ull * f.n;
      if (overlaps(vec, vec_end)) return kCauseField;
    }
  }

  // ranges
  for (const Operand& op : operands)
    if (!op.memory && op.end(last) > cfg.spad_bytes) return kCauseRange;
  if (staged && f.staging_addr + f.staging_bytes > cfg.spad_bytes) return kCauseRange;
  if ((f.flags & kFlagAScaled) && f.a_scale_addr + f.m * blocks > cfg.spad_bytes)
    return kCauseRange;
  if ((f.flags & kFlagBScaled) && f.b_scale_addr + f.n * blocks > cfg.spad_bytes)
    return kCauseRange;
  return check_matmul_output(bytes, true);
}

uint8_t Model::check_sync(const uint8_t* bytes) const {
  uint8_t opcode = bytes[0];
  if (opcode == kOpFence) return (bytes[1] || any_set(bytes, 4, 63)) ? kCauseField : kCauseNone;
  if (opcode == kOpInterrupt)
    return (bytes[1] || (bytes[4] & 0xF8) || any_set(bytes, 5, 63)) ? kCauseField : kCauseNone;

  bool mem_write = opcode == kOpSignal && (bytes[1] & 1);
  uint8_t legal_flags = opcode == kOpSignal ? 1 : 0;
  if (bytes[1] & ~legal_flags) return kCauseField;
  if ((bytes[4] & 0xF0) || any_set(bytes, 5, 7) || any_set(bytes, 12, 15) || any_set(bytes, 24, 63))
    return kCauseField;
  uint64_t addr = field(bytes, 16, 8);
  if (mem_write) {
    if ((addr & 3) || addr >= kAddrLimit) return kCauseField;
  } else if (addr != 0) {
    return kCauseField;
  }
  return kCauseNone;
}

bool Model::execute(uint32_t slot, const uint8_t* bytes, uint8_t* cause) {
  (void)slot;
  uint8_t opcode = bytes[0];
  if (opcode < kOpLoad || opcode > kOpInterrupt) {
    *cause = kCauseOpcode;
    return false;
  }
  switch (opcode) {
    case kOpLoad:
    case kOpStore:
      *cause = check_dma(bytes);
      if (*cause) return false;
      return opcode == kOpLoad ? exec_load(bytes, cause) : exec_store(bytes, cause);
    case kOpMatmul:
      *cause = check_matmul(bytes);
      if (*cause) return false;
      return exec_matmul(bytes, cause);
    case kOpPost:
      *cause = check_post(bytes);
      if (*cause) return false;
      exec_post(bytes);
      return true;
    default:
      break;
  }

  *cause = check_sync(bytes);
  if (*cause) return false;
  uint32_t sem_index = bytes[4] & 0xF;
  uint32_t value = uint32_t(field(bytes, 8, 4));
  switch (opcode) {
    case kOpWait:
      blocked_ = sem_[sem_index] < value;
      return !blocked_;
    case kOpSignal:
      if (bytes[1] & 1) {
        uint64_t addr = field(bytes, 16, 8);
        uint8_t resp = 0;
        if (error_hit(addr, 4, kIdRecord, &resp)) {
          *cause = resp == kSlverr ? kCauseWriteSlverr : kCauseWriteDecerr;
          return false;
        }
        mem.write32(addr, value);
      } else {
        sem_[sem_index] += value;
      }
      return true;
    case kOpFence:
      return true;
    case kOpInterrupt:
      int_status_ |= 1u << (bytes[4] & 7);
      return true;
    default:
      return false;
  }
}

bool Model::exec_load(const uint8_t* bytes, uint8_t* cause) {
  DmaFields f = dma_fields(bytes);
  uint64_t bus = cfg.bus_bytes;
  for (uint32_t i2 = 0; i2 < f.count2; i2++) {
    for (uint32_t i1 = 0; i1 < f.count1; i1++) {
      uint64_t src = f.mem_addr + uint64_t(i2) * f.mem_stride2 + uint64_t(i1) * f.mem_stride1;
      uint64_t first = src / bus * bus;
      uint64_t last = (src + f.row_bytes + bus - 1) / bus * bus;
      uint8_t resp = 0;
      if (error_hit(first, last - first, kIdDmaRead, &resp)) {
        *cause = resp == kSlverr ? kCauseReadSlverr : kCauseReadDecerr;
        return false;
      }
    }
  }
  std::vector<uint8_t> written(cfg.spad_bytes, 0);
  for (uint32_t i2 = 0; i2 < f.count2; i2++) {
    for (uint32_t i1 = 0; i1 < f.count1; i1++) {
      uint64_t src = f.mem_addr + uint64_t(i2) * f.mem_stride2 + uint64_t(i1) * f.mem_stride1;
      uint64_t dst = f.spad_addr + uint64_t(i2) * f.spad_stride2 + uint64_t(i1) * f.spad_stride1;
      for (uint32_t b = 0; b < f.row_bytes; b++) {
        spad[dst + b] = mem.read8(src + b);
        spad_undefined[dst + b] = mem_undefined.read8(src + b) | written[dst + b];
        written[dst + b] = 1;
      }
    }
  }
  return true;
}

bool Model::exec_store(const uint8_t* bytes, uint8_t* cause) {
  DmaFields f = dma_fields(bytes);
  for (uint32_t i2 = 0; i2 < f.count2; i2++) {
    for (uint32_t i1 = 0; i1 < f.count1; i1++) {
      uint64_t dst = f.mem_addr + uint64_t(i2) * f.mem_stride2 + uint64_t(i1) * f.mem_stride1;
      uint8_t resp = 0;
      if (error_hit(dst, f.row_bytes, kIdDmaWrite, &resp)) {
        *cause = resp == kSlverr ? kCauseWriteSlverr : kCauseWriteDecerr;
        return false;
      }
    }
  }
  SparseMem written;
  for (uint32_t i2 = 0; i2 < f.count2; i2++) {
    for (uint32_t i1 = 0; i1 < f.count1; i1++) {
      uint64_t dst = f.mem_addr + uint64_t(i2) * f.mem_stride2 + uint64_t(i1) * f.mem_stride1;
      uint64_t src = f.spad_addr + uint64_t(i2) * f.spad_stride2 + uint64_t(i1) * f.spad_stride1;
      for (uint32_t b = 0; b < f.row_bytes; b++) {
        mem.write8(dst + b, spad[src + b]);
        mem_undefined.write8(dst + b, spad_undefined[src + b] | written.read8(dst + b));
        written.write8(dst + b, 1);
      }
    }
  }
  return true;
}

bool Model::exec_matmul(const uint8_t* bytes, uint8_t* cause) {
  MatmulFields f = matmul_fields(bytes);
  auto operands = matmul_operands(f);
  const Operand& a_op = operands[0];
  const Operand& b_op = operands[1];
  const Operand& c_op = operands[2];

  // error responses on operand reads and result writes in memory
  uint64_t bus = cfg.bus_bytes;
  for (uint32_t batch = 0; batch < f.batch; batch++) {
    for (const Operand* op : {&a_op, &b_op}) {
      if (!op->memory) continue;
      for (uint32_t row = 0; row < op->rows; row++) {
        uint64_t first = op->row(batch, row) / bus * bus;
        uint64_t last = (op->row(batch, row) + op->row_bytes + bus - 1) / bus * bus;
        uint8_t resp = 0;
        if (error_hit(first, last - first, kIdDmaRead, &resp)) {
          *cause = resp == kSlverr ? kCauseReadSlverr : kCauseReadDecerr;
          return false;
        }
      }
    }
  }
  if (c_op.memory) {
    for (uint32_t batch = 0; batch < f.batch; batch++) {
      for (uint32_t row = 0; row < c_op.rows; row++) {
        uint8_t resp = 0;
        if (error_hit(c_op.row(batch, row), c_op.row_bytes, kIdDmaWrite, &resp)) {
          *cause = resp == kSlverr ? kCauseWriteSlverr : kCauseWriteDecerr;
          return false;
        }
      }
    }
  }

  SparseMem written;
  bool fp = is_fp_format(f.a_fmt);
  bool track = f.batch > 1 || c_op.memory;
  for (uint32_t batch = 0; batch < f.batch; batch++) {
    bool undefined = false;
    auto code = [&](const Operand& op, uint8_t format, uint32_t row, uint32_t index) {
      uint64_t addr = op.row(batch, row) + (format == kFmtE2m1 ? index / 2 : index);
      uint8_t byte;
      if (op.memory) {
        byte = mem.read8(addr);
        undefined |= mem_undefined.read8(addr) != 0;
      } else {
        byte = spad[addr];
        undefined |= spad_undefined[addr] != 0;
      }
      if (format != kFmtE2m1) return byte;
      return uint8_t(index & 1 ? byte >> 4 : byte & 0xF);
    };
    bool a_trans = f.flags & kFlagATrans;
    bool b_trans = f.flags & kFlagBTrans;
    std::vector<uint8_t> a(size_t(f.m) * f.k);
    std::vector<uint8_t> b(size_t(f.k) * f.n);
    for (uint32_t m = 0; m < f.m; m++)
      for (uint32_t k = 0; k < f.k; k++)
        a[size_t(m) * f.k + k] = a_trans ? code(a_op, f.a_fmt, k, m) : code(a_op, f.a_fmt, m, k);
    for (uint32_t k = 0; k < f.k; k++)
      for (uint32_t n = 0; n < f.n; n++)
        b[size_t(k) * f.n + n] = b_trans ? code(b_op, f.b_fmt, n, k) : code(b_op, f.b_fmt, k, n);
    std::vector<uint32_t> c(size_t(f.m) * f.n, 0);
    uint8_t kind;
    if (fp) {
      FpGemm gemm{f.a_fmt, f.b_fmt, f.m, f.n, f.k, std::move(a), std::move(b), {}, {}};
      auto gather_scales = [&](uint64_t addr, uint64_t bytes, std::vector<uint8_t>& scales) {
        scales.assign(spad.begin() + addr, spad.begin() + addr + bytes);
        for (uint64_t i = 0; i < bytes; i++) undefined |= spad_undefined[addr + i] != 0;
      };
      if (f.flags & kFlagAScaled)
        gather_scales(f.a_scale_addr, uint64_t(f.m) * gemm.blocks(), gemm.a_scale);
      if (f.flags & kFlagBScaled)
        gather_scales(f.b_scale_addr, uint64_t(f.n) * gemm.blocks(), gemm.b_scale);
      std::FILE* log = fp_log_path.empty() ? nullptr : std::fopen(fp_log_path.c_str(), "a");
      c = fp_gemm(gemm, log);
      if (log) std::fclose(log);
      kind = kKindFp32;
    } else {
      bool a_signed = f.a_fmt == kFmtInt8;
      bool b_signed = f.b_fmt == kFmtInt8;
      for (uint32_t m = 0; m < f.m; m++) {
        uint32_t* c_row = &c[size_t(m) * f.n];
        for (uint32_t k = 0; k < f.k; k++) {
          uint8_t raw_a = a[size_t(m) * f.k + k];
          int32_t a_value = a_signed ? int32_t(int8_t(raw_a)) : int32_t(raw_a);
          if (a_value == 0) continue;
          const uint8_t* b_row = &b[size_t(k) * f.n];
          for (uint32_t n = 0; n < f.n; n++) {
            int32_t b_value = b_signed ? int32_t(int8_t(b_row[n])) : int32_t(b_row[n]);
            c_row[n] += uint32_t(a_value * b_value);
          }
        }
      }
      kind = a_signed || b_signed ? kKindInt32 : kKindUint32;
    }
    write_matmul_c(bytes, c, kind, undefined, c_op.start(batch), c_op.memory,
                   track ? &written : nullptr);
  }

  // staged operands leave the staging region undefined
  if (f.flags & kFlagsMem)
    std::fill_n(spad_undefined.begin() + f.staging_addr, f.staging_bytes, 1);

  // one valid row per M row, pass and N tile
  matmuls++;
  bool wide_pass = f.a_fmt == kFmtE2m1 || (fp && cfg.build == 1);
  uint64_t k_per_pass = wide_pass ? 2 * cfg.rows : cfg.rows;
  uint64_t n_tile = fp && f.a_fmt != kFmtE2m1 && cfg.build == 1 ? 8 : cfg.cols;
  uint64_t passes = (f.k + k_per_pass - 1) / k_per_pass;
  uint64_t n_tiles = (f.n + n_tile - 1) / n_tile;
  active_rows += uint64_t(f.batch) * f.m * passes * n_tiles;
  return true;
}

void Model::mark_destination_undefined(const uint8_t* bytes) {
  uint8_t opcode = bytes[0];
  if (opcode == kOpLoad || opcode == kOpStore) {
    if (check_dma(bytes) != kCauseNone) return;
    DmaFields f = dma_fields(bytes);
    for (uint32_t i2 = 0; i2 < f.count2; i2++) {
      for (uint32_t i1 = 0; i1 < f.count1; i1++) {
        if (opcode == kOpLoad) {
          uint64_t dst = f.spad_addr + uint64_t(i2) * f.spad_stride2 + uint64_t(i1) * f.spad_stride1;
          std::fill_n(spad_undefined.begin() + dst, f.row_bytes, 1);
        } else {
          uint64_t dst = f.mem_addr + uint64_t(i2) * f.mem_stride2 + uint64_t(i1) * f.mem_stride1;
          mem_undefined.fill(dst, 1, f.row_bytes);
        }
      }
    }
  } else if (opcode == kOpMatmul) {
    MatmulFields f = matmul_fields(bytes);
    const Operand c_op = matmul_operands(f)[2];
    for (uint32_t batch = 0; batch < f.batch; batch++) {
      for (uint32_t m = 0; m < f.m; m++) {
        uint64_t dst = c_op.row(batch, m);
        if (c_op.memory) {
          mem_undefined.fill(dst, 1, c_op.row_bytes);
          continue;
        }
        // a C range outside the scratchpad can only be a RANGE failure, which writes nothing
        if (dst + c_op.row_bytes > cfg.spad_bytes) break;
        std::fill_n(spad_undefined.begin() + dst, c_op.row_bytes, 1);
      }
    }
    uint64_t staging_end = std::min<uint64_t>(f.staging_addr + f.staging_bytes, cfg.spad_bytes);
    if ((f.flags & kFlagsMem) && f.staging_addr < staging_end)
      std::fill(spad_undefined.begin() + f.staging_addr, spad_undefined.begin() + staging_end, 1);
  } else if (opcode == kOpPost) {
    mark_post_undefined(bytes);
  } else if (opcode == kOpSignal && (bytes[1] & 1)) {
    mem_undefined.fill(field(bytes, 16, 8), 1, 4);
  }
}

std::vector<MemDiff> compare_mem(const SparseMem& expected, const SparseMem& actual,
                                 const SparseMem& undefined, size_t limit) {
  std::vector<MemDiff> diffs;
  std::vector<uint64_t> pages;
  for (const auto& entry : expected.pages()) pages.push_back(entry.first);
  for (const auto& entry : actual.pages()) pages.push_back(entry.first);
  std::sort(pages.begin(), pages.end());
  pages.erase(std::unique(pages.begin(), pages.end()), pages.end());
  for (uint64_t page : pages) {
    uint64_t base = page * SparseMem::kPageBytes;
    for (uint64_t i = 0; i < SparseMem::kPageBytes; i++) {
      uint8_t want = expected.read8(base + i);
      uint8_t got = actual.read8(base + i);
      if (want != got && !undefined.read8(base + i)) {
        diffs.push_back(MemDiff{base + i, want, got});
        if (diffs.size() >= limit) return diffs;
      }
    }
  }
  return diffs;
}

}  // namespace jm
