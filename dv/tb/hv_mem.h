#pragma once
#include <cstdint>
#include <cstring>
#include <memory>
#include <unordered_map>

#include "hv_bitreader.h"

namespace tb {

constexpr uint64_t kAddrMask = (1ull << 40) - 1;

// sparse 40-bit byte memory
class Memory {
 public:
  static constexpr uint64_t kPageBits = 12;
  static constexpr uint64_t kPageBytes = 1ull << kPageBits;

  uint8_t read8(uint64_t addr) const {
    addr &= kAddrMask;
    auto it = pages_.find(addr >> kPageBits);
    if (it == pages_.end()) return fill_byte(addr);
    return it->second[addr & (kPageBytes - 1)];
  }

  void write8(uint64_t addr, uint8_t value) { page(addr)[addr & (kPageBytes - 1)] = value; }

  void read(uint64_t addr, void* dst, size_t bytes) const {
    uint8_t* out = static_cast<uint8_t*>(dst);
    for (size_t i = 0; i < bytes; ++i) out[i] = read8(addr + i);
  }

  void write(uint64_t addr, const void* src, size_t bytes) {
    const uint8_t* in = static_cast<const uint8_t*>(src);
    for (size_t i = 0; i < bytes; ++i) write8(addr + i, in[i]);
  }

  void fill(uint64_t addr, uint8_t value, size_t bytes) {
    for (size_t i = 0; i < bytes; ++i) write8(addr + i, value);
  }

  uint32_t read32(uint64_t addr) const {
    uint32_t v = 0;
    for (int i = 3; i >= 0; --i) v = (v << 8) | read8(addr + i);
    return v;
  }

  void write32(uint64_t addr, uint32_t value) {
    for (int i = 0; i < 4; ++i) write8(addr + i, static_cast<uint8_t>(value >> (8 * i)));
  }

  // never-written bytes read as an address hash, so a read of memory nobody filled shows up as noise
  static uint8_t fill_byte(uint64_t addr) {
    uint64_t h = (addr + 0x9e3779b97f4a7c15ull) * 0xbf58476d1ce4e5b9ull;
    return static_cast<uint8_t>(h >> 56);
  }

 private:
  uint8_t* page(uint64_t addr) {
    addr &= kAddrMask;
    auto& p = pages_[addr >> kPageBits];
    if (!p) {
      p.reset(new uint8_t[kPageBytes]);
      uint64_t base = addr & ~(kPageBytes - 1);
      for (uint64_t i = 0; i < kPageBytes; ++i) p[i] = fill_byte(base + i);
    }
    return p.get();
  }

  std::unordered_map<uint64_t, std::unique_ptr<uint8_t[]>> pages_;
};

class MemoryReader : public hv::MemReader {
 public:
  explicit MemoryReader(const Memory& memory) : memory_(memory) {}
  uint8_t read8(uint64_t addr) const override { return memory_.read8(addr); }

 private:
  const Memory& memory_;
};

// bump allocator over the 40-bit space, starting above 4 GB so address bits [39:32] are exercised
class Allocator {
 public:
  explicit Allocator(uint64_t base = 0x12'3400'0000ull) : next_(base) {}

  uint64_t alloc(uint64_t bytes, uint64_t align = 256, uint64_t gap = 4096) {
    uint64_t addr = (next_ + align - 1) & ~(align - 1);
    next_ = addr + bytes + gap;
    return addr;
  }

 private:
  uint64_t next_;
};

}  // namespace tb
