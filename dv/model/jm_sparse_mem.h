#pragma once

#include <array>
#include <cstdint>
#include <cstring>
#include <map>
#include <memory>

namespace jm {

// byte memory in 4 KiB pages, unwritten bytes read as the fill value
class SparseMem {
 public:
  static constexpr uint64_t kPageBytes = 4096;
  using Page = std::array<uint8_t, kPageBytes>;

  explicit SparseMem(uint8_t fill = 0) : fill_(fill) {}

  SparseMem(const SparseMem& other) : fill_(other.fill_) {
    for (const auto& [index, page] : other.pages_) pages_[index] = std::make_unique<Page>(*page);
  }

  SparseMem& operator=(const SparseMem& other) {
    if (this == &other) return *this;
    fill_ = other.fill_;
    pages_.clear();
    for (const auto& [index, page] : other.pages_) pages_[index] = std::make_unique<Page>(*page);
    return *this;
  }

  uint8_t read8(uint64_t addr) const {
    auto it = pages_.find(addr / kPageBytes);
    return it == pages_.end() ? fill_ : (*it->second)[addr % kPageBytes];
  }

  void write8(uint64_t addr, uint8_t value) { page(addr)[addr % kPageBytes] = value; }

  void read(uint64_t addr, void* out, uint64_t bytes) const {
    auto* dst = static_cast<uint8_t*>(out);
    for (uint64_t i = 0; i < bytes; i++) dst[i] = read8(addr + i);
  }

  void write(uint64_t addr, const void* in, uint64_t bytes) {
    const auto* src = static_cast<const uint8_t*>(in);
    for (uint64_t i = 0; i < bytes; i++) write8(addr + i, src[i]);
  }

  void fill(uint64_t addr, uint8_t value, uint64_t bytes) {
    for (uint64_t i = 0; i < bytes; i++) write8(addr + i, value);
  }

  uint32_t read32(uint64_t addr) const {
    uint32_t value = 0;
    for (int i = 0; i < 4; i++) value |= uint32_t(read8(addr + i)) << (8 * i);
    return value;
  }

  uint64_t read64(uint64_t addr) const {
    return uint64_t(read32(addr)) | (uint64_t(read32(addr + 4)) << 32);
  }

  void write32(uint64_t addr, uint32_t value) {
    for (int i = 0; i < 4; i++) write8(addr + i, uint8_t(value >> (8 * i)));
  }

  void clear() { pages_.clear(); }

  uint8_t fill_value() const { return fill_; }

  const std::map<uint64_t, std::unique_ptr<Page>>& pages() const { return pages_; }

 private:
  Page& page(uint64_t addr) {
    auto& slot = pages_[addr / kPageBytes];
    if (!slot) {
      slot = std::make_unique<Page>();
      slot->fill(fill_);
    }
    return *slot;
  }

  uint8_t fill_;
  std::map<uint64_t, std::unique_ptr<Page>> pages_;
};

}  // namespace jm
