#include <algorithm>
#include <stdexcept>
#include <string>

#include "jm_model.h"
#include "jm_model_cvt.h"

namespace jm {

namespace {

uint64_t field(const uint8_t* bytes, int offset, int size) {
  uint64_t value = 0;
  for (int i = 0; i < size; i++) value |= uint64_t(bytes[offset + i]) << (8 * i);
  return value;
}

constexpr uint8_t kPostRowMax = 0x01;
constexpr uint8_t kPostRowSum = 0x02;
constexpr uint8_t kPostSubExp = 0x04;
constexpr uint8_t kPostNormalize = 0x08;
constexpr uint8_t kPostScale = 0x10;
constexpr uint8_t kPostBias = 0x20;

struct PostFields {
  uint8_t flags;
  uint8_t in_fmt;
  uint8_t out_fmt;
  uint8_t function;
  bool ovf_nan;
  uint32_t rows;
  uint32_t cols;
  uint32_t src_addr;
  uint32_t dst_addr;
  uint32_t src_stride;
  uint32_t dst_stride;
  uint32_t row_value_addr;
  uint32_t red_addr;
  uint32_t vec_addr;
};

PostFields post_fields(const uint8_t* bytes) {
  PostFields f;
  f.flags = bytes[1];
  f.in_fmt = bytes[4] & 0xF;
  f.out_fmt = bytes[4] >> 4;
  f.function = bytes[5] & 0xF;
  f.ovf_nan = bytes[5] & 0x10;
  f.rows = uint32_t(field(bytes, 8, 2)) + 1;
  f.cols = uint32_t(field(bytes, 10, 2)) + 1;
  f.src_addr = uint32_t(field(bytes, 12, 4));
  f.dst_addr = uint32_t(field(bytes, 16, 4));
  f.src_stride = uint32_t(field(bytes, 20, 4));
  f.dst_stride = uint32_t(field(bytes, 24, 4));
  f.row_value_addr = uint32_t(field(bytes, 28, 4));
  f.red_addr = uint32_t(field(bytes, 32, 4));
  f.vec_addr = uint32_t(field(bytes, 36, 4));
  return f;
}

// codes past SFU_RSQRT have no function
constexpr uint8_t kLastFunction = 7;

uint32_t in_bytes(uint8_t in_fmt) { return in_fmt == kKindBf16 ? 2 : 4; }

struct Vectors {
  uint64_t scale_addr;
  uint64_t bias_addr;
  uint64_t end;
};

// the bias vector starts at the first line boundary after the scale vector
Vectors vector_layout(uint64_t vec_addr, uint32_t count, bool scale, bool bias, uint32_t line) {
  Vectors v{vec_addr, vec_addr, vec_addr};
  if (scale) {
    v.end = vec_addr + 4ull * count;
    v.bias_addr = (v.end + line - 1) / line * line;
  }
  if (bias) v.end = v.bias_addr + 4ull * count;
  return v;
}

}  // namespace

uint32_t Model::spad_read32(uint64_t addr, bool* undefined) const {
  uint32_t value = 0;
  for (int i = 0; i < 4; i++) {
    value |= uint32_t(spad[addr + i]) << (8 * i);
    *undefined |= spad_undefined[addr + i] != 0;
  }
  return value;
}

// the field rules alone, or the vector range alone
uint8_t Model::check_matmul_output(const uint8_t* bytes, bool range) const {
  bool integer_inputs = (bytes[4] & 0xF) <= 1 && (bytes[4] >> 4) <= 1;
  uint8_t output = bytes[5];
  uint8_t out_fmt = output & 0xF;
  uint8_t function = bytes[6] & 0xF;
  bool scale = output & 0x20;
  bool bias = output & 0x40;
  if (!range) {
    if (function > kLastFunction) return kCauseField;
    if ((scale || bias) && field(bytes, 58, 3) % cfg.line_bytes) return kCauseField;
    return out_fmt == kOutInt32 && (!integer_inputs || scale || bias || function) ? kCauseField
                                                                                  : kCauseNone;
  }
  if (!scale && !bias) return kCauseNone;
  uint32_t n = uint32_t(field(bytes, 10, 2)) + 1;
  Vectors v = vector_layout(field(bytes, 58, 3), n, scale, bias, cfg.line_bytes);
  return v.end > cfg.spad_bytes ? kCauseRange : kCauseNone;
}

void Model::write_matmul_c(const uint8_t* bytes, const std::vector<uint32_t>& acc, uint8_t kind,
                           bool undefined, uint64_t c_addr, bool to_memory, SparseMem* written) {
  uint32_t m_count = uint32_t(field(bytes, 8, 2)) + 1;
  uint32_t n_count = uint32_t(field(bytes, 10, 2)) + 1;
  uint32_t c_stride = uint32_t(field(bytes, 40, 3));
  OutputStep step;
  step.out_fmt = bytes[5] & 0xF;
  step.ovf_nan = bytes[5] & 0x10;
  step.scale = bytes[5] & 0x20;
  step.bias = bytes[5] & 0x40;
  step.function = bytes[6] & 0xF;

  std::vector<uint32_t> scale(n_count, 0);
  std::vector<uint32_t> bias(n_count, 0);
  Vectors v = vector_layout(field(bytes, 58, 3), n_count, step.scale, step.bias, cfg.line_bytes);
  for (uint32_t n = 0; n < n_count; n++) {
    if (step.scale) scale[n] = spad_read32(v.scale_addr + 4ull * n, &undefined);
    if (step.bias) bias[n] = spad_read32(v.bias_addr + 4ull * n, &undefined);
  }

  uint32_t size = out_bytes(step.out_fmt);
  for (uint32_t m = 0; m < m_count; m++) {
    for (uint32_t n = 0; n < n_count; n++) {
      uint32_t value = 0;
      if (!convert_element(acc[size_t(m) * n_count + n], kind, step, scale[n], bias[n], &value))
        throw std::runtime_error("model: special function " + std::to_string(step.function) +
                                 " has no model");
      uint64_t addr = c_addr + uint64_t(m) * c_stride + uint64_t(size) * n;
      for (uint32_t i = 0; i < size; i++) {
        // a byte written twice by one command keeps whichever write landed last
        bool twice = false;
        if (written) {
          twice = written->read8(addr + i);
          written->write8(addr + i, 1);
        }
        if (to_memory) {
          mem.write8(addr + i, uint8_t(value >> (8 * i)));
          mem_undefined.write8(addr + i, undefined || twice);
        } else {
          spad[addr + i] = uint8_t(value >> (8 * i));
          spad_undefined[addr + i] = undefined || twice;
        }
      }
    }
  }
}

uint8_t Model::check_post(const uint8_t* bytes) const {
  if (!conversion_built) return kCauseField;
  PostFields f = post_fields(bytes);
  if ((f.flags & 0xC0) || (bytes[5] & 0xE0) || bytes[6] || bytes[7]) return kCauseField;
  for (int i = 40; i < 64; i++)
    if (bytes[i]) return kCauseField;
  if (f.in_fmt > kKindBf16 || f.out_fmt > kOutInt8) return kCauseField;
  if (f.function > kLastFunction) return kCauseField;
  if ((f.flags & kPostSubExp) && f.function) return kCauseField;
  if ((f.flags & kPostRowMax) && (f.flags & kPostRowSum)) return kCauseField;
  bool integer_in = f.in_fmt == kKindInt32 || f.in_fmt == kKindUint32;
  if (f.out_fmt == kOutInt32 && (!integer_in || f.function || f.flags)) return kCauseField;

  uint32_t line = cfg.line_bytes;
  if (f.src_addr % line || f.dst_addr % line || f.src_stride % line || f.dst_stride % line)
    return kCauseField;
  bool row_value = f.flags & (kPostSubExp | kPostNormalize);
  bool reduce = f.flags & (kPostRowMax | kPostRowSum);
  bool vectors = f.flags & (kPostScale | kPostBias);
  if ((row_value && f.row_value_addr % 4) || (reduce && f.red_addr % 4) ||
      (vectors && f.vec_addr % line))
    return kCauseField;
  uint64_t src_row = uint64_t(f.cols) * in_bytes(f.in_fmt);
  uint64_t dst_row = uint64_t(f.cols) * out_bytes(f.out_fmt);
  if (f.rows > 1 && (f.src_stride < src_row || f.dst_stride < dst_row)) return kCauseField;

  uint64_t spad_size = cfg.spad_bytes;
  uint64_t src_end = uint64_t(f.src_addr) + uint64_t(f.rows - 1) * f.src_stride + src_row;
  uint64_t dst_end = uint64_t(f.dst_addr) + uint64_t(f.rows - 1) * f.dst_stride + dst_row;
  if (src_end > spad_size || dst_end > spad_size) return kCauseRange;
  if (row_value && uint64_t(f.row_value_addr) + 4ull * f.rows > spad_size) return kCauseRange;
  if (reduce && uint64_t(f.red_addr) + 4ull * f.rows > spad_size) return kCauseRange;
  bool scale = f.flags & kPostScale;
  bool bias = f.flags & kPostBias;
  if ((scale || bias) && vector_layout(f.vec_addr, f.cols, scale, bias, line).end > spad_size)
    return kCauseRange;
  return kCauseNone;
}

void Model::exec_post(const uint8_t* bytes) {
  PostFields f = post_fields(bytes);
  bool scale = f.flags & kPostScale;
  bool bias = f.flags & kPostBias;
  bool sub_exp = f.flags & kPostSubExp;
  bool normalize = f.flags & kPostNormalize;
  bool reduce = f.flags & (kPostRowMax | kPostRowSum);
  bool undefined = false;

  // vectors
  std::vector<uint32_t> scale_vec(f.cols, 0);
  std::vector<uint32_t> bias_vec(f.cols, 0);
  Vectors v = vector_layout(f.vec_addr, f.cols, scale, bias, cfg.line_bytes);
  for (uint32_t c = 0; c < f.cols; c++) {
    if (scale) scale_vec[c] = spad_read32(v.scale_addr + 4ull * c, &undefined);
    if (bias) bias_vec[c] = spad_read32(v.bias_addr + 4ull * c, &undefined);
  }

  // bytes read by the command, 1 for the source and 2 for row values and vectors
  uint32_t src_size = in_bytes(f.in_fmt);
  std::vector<uint8_t> reads(cfg.spad_bytes, 0);
  for (uint32_t r = 0; r < f.rows; r++)
    std::fill_n(reads.begin() + f.src_addr + uint64_t(r) * f.src_stride, uint64_t(f.cols) * src_size, 1);
  if (sub_exp || normalize)
    for (uint64_t i = 0; i < 4ull * f.rows; i++) reads[f.row_value_addr + i] |= 2;
  for (uint64_t i = 0; i < 4ull * f.cols; i++) {
    if (scale) reads[v.scale_addr + i] |= 2;
    if (bias) reads[v.bias_addr + i] |= 2;
  }
  // only a destination exactly over the source with no wider elements is defined
  bool in_place = f.dst_addr == f.src_addr && f.dst_stride == f.src_stride &&
                  out_bytes(f.out_fmt) <= src_size;

  // read everything first so that an overlapping destination sees the old source
  std::vector<uint32_t> raw(size_t(f.rows) * f.cols);
  std::vector<uint32_t> row_value(f.rows, 0);
  for (uint32_t r = 0; r < f.rows; r++) {
    for (uint32_t c = 0; c < f.cols; c++) {
      uint64_t addr = f.src_addr + uint64_t(r) * f.src_stride + uint64_t(c) * src_size;
      uint32_t value = 0;
      for (uint32_t i = 0; i < src_size; i++) {
        value |= uint32_t(spad[addr + i]) << (8 * i);
        undefined |= spad_undefined[addr + i] != 0;
      }
      raw[size_t(r) * f.cols + c] = value;
    }
    if (sub_exp || normalize) row_value[r] = spad_read32(f.row_value_addr + 4ull * r, &undefined);
  }

  uint32_t dst_size = out_bytes(f.out_fmt);
  std::vector<uint32_t> reduced(f.rows, 0);
  for (uint32_t r = 0; r < f.rows; r++) {
    uint32_t reciprocal = 0;
    if (normalize && !sfu_reciprocal(row_value[r], &reciprocal))
      throw std::runtime_error("model: reciprocal has no model");
    std::vector<uint32_t> values(f.cols);
    for (uint32_t c = 0; c < f.cols; c++) {
      uint32_t element = raw[size_t(r) * f.cols + c];
      uint32_t x = to_fp32(element, f.in_fmt);
      if (scale) x = fp32_mul(x, scale_vec[c]);
      if (bias) x = fp32_add(x, bias_vec[c]);
      if (sub_exp) {
        if (!sfu_exp(fp32_sub(x, row_value[r]), &x)) throw std::runtime_error("model: exp has no model");
      } else if (!special_function(f.function, x, &x)) {
        throw std::runtime_error("model: special function " + std::to_string(f.function) +
                                 " has no model");
      }
      if (normalize) x = fp32_mul(x, reciprocal);
      values[c] = x;

      uint32_t out = f.out_fmt == kOutInt32 ? element : convert_fp32(x, f.out_fmt, f.ovf_nan);
      uint64_t addr = f.dst_addr + uint64_t(r) * f.dst_stride + uint64_t(c) * dst_size;
      for (uint32_t i = 0; i < dst_size; i++) {
        uint8_t read = reads[addr + i];
        spad[addr + i] = uint8_t(out >> (8 * i));
        spad_undefined[addr + i] = undefined || (read & 2) || ((read & 1) && !in_place);
      }
    }
    if (reduce) reduced[r] = reduce_row(values, f.flags & kPostRowMax);
  }

  if (!reduce) return;
  for (uint32_t r = 0; r < f.rows; r++) {
    uint64_t addr = f.red_addr + 4ull * r;
    for (int i = 0; i < 4; i++) {
      spad[addr + i] = uint8_t(reduced[r] >> (8 * i));
      spad_undefined[addr + i] = undefined || reads[addr + i];
    }
  }
}

void Model::mark_post_undefined(const uint8_t* bytes) {
  if (check_post(bytes) == kCauseRange) return;
  PostFields f = post_fields(bytes);
  uint64_t row = uint64_t(f.cols) * out_bytes(f.out_fmt > kOutInt8 ? kOutInt32 : f.out_fmt);
  for (uint32_t r = 0; r < f.rows; r++) {
    uint64_t dst = f.dst_addr + uint64_t(r) * f.dst_stride;
    if (dst + row > cfg.spad_bytes) break;
    std::fill_n(spad_undefined.begin() + dst, row, 1);
  }
  if ((f.flags & (kPostRowMax | kPostRowSum)) && uint64_t(f.red_addr) + 4ull * f.rows <= cfg.spad_bytes)
    std::fill_n(spad_undefined.begin() + f.red_addr, 4ull * f.rows, 1);
}

}  // namespace jm
