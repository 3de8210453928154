#include <cstdint>
#include <memory>

#include "jm_model.h"

namespace {

// ring and completion records of the model, in its own memory
constexpr uint64_t kRingBase = 0x10000;
constexpr uint64_t kRecordBase = 0x20000;
constexpr uint32_t kRingLog2 = 4;

std::unique_ptr<jm::Model> model;
uint8_t command[64];
uint32_t tail = 0;

}  // namespace

extern "C" void jm_vpu_ref_open(int build) {
  model = std::make_unique<jm::Model>(jm::BuildCfg::make(build));
  model->reg_write(jm::reg::kRingBaseLo, uint32_t(kRingBase));
  model->reg_write(jm::reg::kRingSize, kRingLog2);
  model->reg_write(jm::reg::kCqBaseLo, uint32_t(kRecordBase));
  model->reg_write(jm::reg::kCtrl, jm::reg::kCtrlEnable);
  tail = 0;
}

extern "C" void jm_vpu_ref_spad_set(int addr, int value) {
  model->spad[addr] = uint8_t(value);
  model->spad_undefined[addr] = 0;
}

// the byte in bits 7:0, bit 8 set where the model leaves it undefined
extern "C" int jm_vpu_ref_spad_get(int addr) {
  return model->spad[addr] | (model->spad_undefined[addr] ? 0x100 : 0);
}

extern "C" void jm_vpu_ref_cmd_byte(int index, int value) { command[index] = uint8_t(value); }

// runs the command through the model's ring, returns its status and cause as status << 8 | cause
extern "C" int jm_vpu_ref_post() {
  uint64_t entry = kRingBase + 64ull * tail;
  for (int i = 0; i < 64; i++) model->mem.write8(entry + i, command[i]);
  tail = (tail + 1) & ((1u << kRingLog2) - 1);
  size_t records = model->records.size();
  model->reg_write(jm::reg::kRingTail, tail);
  model->run();
  if (model->records.size() != records + 1) return 0xFFFF;
  const jm::Record& record = model->records.back();
  return record.status << 8 | record.cause;
}
