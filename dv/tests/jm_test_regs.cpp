#include "jm_test_util.h"

namespace jm {

namespace {

const uint32_t kUndefined[] = {0x018, 0x01C, 0x058, 0x05C, 0x070, 0x074,
                               0x07C, 0x0C0, 0x100, 0x400, 0x800, 0xFFC};
const uint32_t kReadOnly[] = {reg::kId,       reg::kVersion,   reg::kConfig0,   reg::kConfig1,
                              reg::kStatus,   reg::kRetired,   reg::kErrCause,  reg::kErrIndex,
                              reg::kErrAddrLo, reg::kErrAddrHi, reg::kCyclesLo, reg::kCyclesHi,
                              reg::kActiveLo, reg::kActiveHi};

std::vector<uint32_t> defined_offsets(const Model& model) {
  std::vector<uint32_t> offsets;
  for (uint32_t offset = 0; offset < 0xC0; offset += 4)
    if (model.reg_defined(offset)) offsets.push_back(offset);
  return offsets;
}

void expect_reg(Tb& tb, uint32_t offset, uint32_t want) {
  uint32_t got = tb.read_reg(offset);
  tb.check(got == want, "register " + hex(offset) + " reads " + hex(got) + ", expected " + hex(want));
}

}  // namespace

JM_TEST(reg_reset) {
  for (uint32_t offset : defined_offsets(tb.model)) expect_reg(tb, offset, tb.model.reg_read(offset));
  for (uint32_t offset : kUndefined) {
    uint8_t resp = 0;
    uint32_t value = tb.axil_read(offset, &resp);
    tb.check(resp == kSlverr && value == 0, "read of undefined " + hex(offset) + " gave RRESP " +
                                                std::to_string(resp) + " data " + hex(value));
  }
}

JM_TEST(reg_access) {
  // plain read-write fields
  const uint32_t kPatterns[] = {0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 0x00000000};
  const uint32_t kRw[] = {reg::kRingBaseLo, reg::kRingBaseHi, reg::kCqBaseLo, reg::kCqBaseHi,
                          reg::kIntEnable};
  for (uint32_t offset : kRw) {
    for (uint32_t pattern : kPatterns) {
      tb.write_reg(offset, pattern);
      expect_reg(tb, offset, tb.model.reg_read(offset));
    }
  }
  for (uint32_t sem = 0; sem < 16; sem++) {
    uint32_t value = uint32_t(tb.rng());
    tb.write_reg(reg::kSem0 + 4 * sem, value);
    expect_reg(tb, reg::kSem0 + 4 * sem, value);
  }

  // byte strobes
  for (uint8_t strobe = 1; strobe < 16; strobe++) {
    tb.write_reg(reg::kSem0 + 12, uint32_t(tb.rng()), strobe);
    expect_reg(tb, reg::kSem0 + 12, tb.model.reg_read(reg::kSem0 + 12));
    tb.write_reg(reg::kRingBaseLo, uint32_t(tb.rng()), strobe);
    expect_reg(tb, reg::kRingBaseLo, tb.model.reg_read(reg::kRingBaseLo));
  }

  // ring size limits and tail masking
  for (uint32_t size : {0u, 17u, 31u, 1u, 16u, 4u}) {
    tb.write_reg(reg::kRingSize, size);
    expect_reg(tb, reg::kRingSize, tb.model.reg_read(reg::kRingSize));
  }
  tb.write_reg(reg::kRingTail, 0x1235);
  expect_reg(tb, reg::kRingTail, 0x5);
  tb.write_reg(reg::kRingHead, 0x5);
  expect_reg(tb, reg::kRingHead, 0x5);

  // read-only registers keep their values and answer OKAY
  for (uint32_t offset : kReadOnly) {
    uint32_t before = tb.read_reg(offset);
    tb.write_reg(offset, ~before);
    if (offset == reg::kCyclesLo || offset == reg::kCyclesHi) continue;
    expect_reg(tb, offset, before);
  }

  // undefined offsets
  for (uint32_t offset : kUndefined) {
    uint8_t resp = tb.axil_write(offset, 0xFFFFFFFF);
    tb.check(resp == kSlverr, "write to undefined " + hex(offset) + " gave BRESP " + std::to_string(resp));
  }

  // control bits that only act
  tb.write_reg(reg::kCtrl, reg::kCtrlEnable | reg::kCtrlClearError);
  expect_reg(tb, reg::kCtrl, reg::kCtrlEnable);

  // disabled-only registers refuse writes while enabled
  const uint32_t kDisabledOnly[] = {reg::kRingBaseLo, reg::kRingBaseHi, reg::kRingSize,
                                    reg::kCqBaseLo,   reg::kCqBaseHi,   reg::kRingHead};
  for (uint32_t offset : kDisabledOnly) {
    uint32_t before = tb.read_reg(offset);
    uint32_t value = offset == reg::kRingSize ? 3 : 0x40;
    uint8_t resp = tb.axil_write(offset, value);
    tb.model.reg_write(offset, value);
    tb.check(resp == kSlverr, "write to " + hex(offset) + " while enabled gave BRESP " +
                                  std::to_string(resp) + ", expected SLVERR");
    expect_reg(tb, offset, before);
  }
  tb.write_reg(reg::kRingTail, 0x5);
  tb.write_reg(reg::kCtrl, 0);
  tb.write_reg(reg::kRingSize, 3);
  expect_reg(tb, reg::kRingSize, 3);
  tb.check(tb.read_reg(reg::kStatus) == 0, "STATUS not 0 with an empty ring");
}

JM_TEST(reg_first_cycle_access) {
  // an access presented while reset is released completes once the reset has settled
  tb.assert_reset();
  tb.tick(5);
  tb.release_reset();
  uint8_t resp = 0;
  uint32_t value = tb.axil_read(reg::kId, &resp);
  tb.check(resp == kOkay && value == 0x4A4D5855, "first read after reset gave RRESP " +
                                                     std::to_string(resp) + " data " + hex(value));

  tb.assert_reset();
  tb.tick(3);
  tb.release_reset();
  tb.write_reg(reg::kSem0 + 8, 0x12345678);
  expect_reg(tb, reg::kSem0 + 8, 0x12345678);
}

JM_TEST(interrupts) {
  start_engine(tb, 5);
  tb.write_reg(reg::kIntEnable, 0);
  std::vector<Cmd> cmds;
  for (uint8_t vector = 0; vector < 8; vector++) {
    cmds.push_back(cmd_interrupt(uint16_t(0x100 + vector), vector));
    cmds.push_back(cmd_fence(uint16_t(0x200 + vector)));
  }
  tb.submit(cmds);
  tb.wait_idle(budget(100));
  tb.compare_with_model();

  // irq follows every enable bit alone
  for (uint32_t bit = 0; bit < 8; bit++) {
    tb.write_reg(reg::kIntEnable, 1u << bit);
    tb.tick(3);
    tb.compare_with_model();
  }

  // W1C one bit at a time
  tb.write_reg(reg::kIntEnable, 0x3FF);
  for (uint32_t bit = 0; bit < 8; bit++) {
    tb.write_reg(reg::kIntStatus, 1u << bit);
    tb.tick(3);
    tb.compare_with_model();
  }
  tb.write_reg(reg::kIntStatus, 0xFFFFFFFF);
  tb.compare_with_model();
}

JM_TEST(counters) {
  start_engine(tb);
  uint64_t cycles_before = tb.read_counter(reg::kCyclesLo);
  tb.check(cycles_before == 0, "CYCLES is " + std::to_string(cycles_before) + " while idle since reset");
  std::vector<Cmd> cmds;
  for (int i = 0; i < 10; i++) cmds.push_back(cmd_fence(uint16_t(i)));
  uint64_t start = tb.cycle;
  tb.submit(cmds);
  tb.wait_idle(budget(100));
  uint64_t elapsed = tb.cycle - start;
  uint64_t cycles = tb.read_counter(reg::kCyclesLo);
  tb.check(cycles > 0 && cycles <= elapsed, "CYCLES is " + std::to_string(cycles) + " after " +
                                                std::to_string(elapsed) + " cycles of work");
  tb.tick(200);
  uint64_t cycles_idle = tb.read_counter(reg::kCyclesLo);
  tb.check(cycles_idle == cycles, "CYCLES moved while idle");
  uint64_t active = tb.read_counter(reg::kActiveLo);
  tb.check(active == 0, "ACTIVE is " + std::to_string(active) + " without a matmul");
  tb.compare_with_model();
}

}  // namespace jm
