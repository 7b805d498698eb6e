#pragma once
#include <cstddef>
#include <cstdint>
#include <vector>

namespace hv {

struct MemReader {
  virtual ~MemReader() {}
  virtual uint8_t read8(uint64_t addr) const = 0;
};

// one buffer placed at address base, zero elsewhere
struct SpanMem : MemReader {
  const uint8_t* p = nullptr;
  size_t n = 0;
  uint64_t base = 0;
  SpanMem() {}
  SpanMem(const uint8_t* data, size_t size, uint64_t base_addr = 0) : p(data), n(size), base(base_addr) {}
  uint8_t read8(uint64_t a) const override {
    if (a < base) return 0;
    a -= base;
    return a < n ? p[a] : 0;
  }
};

// RBSP reader over the stored bytes [start, end) of a NAL unit. Emulation
// prevention bytes are dropped on the fly (ITU-T H.264 clause 7.4.1), while
// positions stay addresses of the stored bytes. zeros_before is the number
// of 0x00 bytes (0 to 2) directly before start.
class BitReader {
 public:
  BitReader() {}
  BitReader(const MemReader* mem, uint64_t start, uint64_t end, int bit = 0, int zeros_before = 0)
      : mem_(mem), start_(start), end_(end) {
    cur_ = start;
    bit_ = bit;
    zeros_ = zeros_before;
    if (cur_ < end_) {
      cur_byte_ = mem_->read8(cur_);
      if (bit_ == 0 && zeros_ >= 2 && cur_byte_ == 0x03) advance_byte();
    }
  }

  static BitReader over(const SpanMem* m) { return BitReader(m, m->base, m->base + m->n); }

  uint32_t u1() {
    if (cur_ >= end_) {
      overrun_ = true;
      return 0;
    }
    uint32_t b = (cur_byte_ >> (7 - bit_)) & 1;
    ++bit_;
    ++bits_consumed_;
    if (bit_ == 8) {
      bit_ = 0;
      advance_byte();
    }
    return b;
  }
  uint32_t u(int n) {
    uint32_t v = 0;
    for (int i = 0; i < n; ++i) v = (v << 1) | u1();
    return v;
  }
  uint64_t u64(int n) {
    uint64_t v = 0;
    for (int i = 0; i < n; ++i) v = (v << 1) | u1();
    return v;
  }
  uint32_t peek(int n) const {
    BitReader c = *this;
    return c.u(n);
  }

  // exp-golomb codes, an error when longer than max_lz leading zeros
  uint32_t ue(int max_lz = 31) {
    int lz = 0;
    while (u1() == 0) {
      ++lz;
      if (overrun_ || lz > max_lz) {
        error_ = true;
        return 0;
      }
    }
    if (lz == 0) return 0;
    uint64_t v = ((uint64_t)1 << lz) - 1 + u64(lz);
    if (v > 0xffffffffull) {
      error_ = true;
      return 0;
    }
    return (uint32_t)v;
  }
  int32_t se(int max_lz = 31) {
    uint32_t k = ue(max_lz);
    if (k & 1) return (int32_t)((k + 1) / 2);
    return -(int32_t)(k / 2);
  }
  uint32_t te(int range, int max_lz = 31) {
    if (range > 1) return ue(max_lz);
    return 1 - u1();
  }

  bool byte_aligned() const { return bit_ == 0; }
  bool more_rbsp_data() {
    find_stop();
    if (!has_stop_) return false;
    if (cur_ < stop_byte_) return true;
    if (cur_ == stop_byte_ && bit_ < stop_bit_) return true;
    return false;
  }
  // counts emulation prevention bytes too
  int64_t bits_left_raw() const {
    if (cur_ >= end_) return 0;
    return (int64_t)(end_ - cur_) * 8 - bit_;
  }

  uint64_t pos_byte() const { return cur_; }
  int pos_bit() const { return bit_; }
  uint64_t end() const { return end_; }
  uint64_t bits_consumed() const { return bits_consumed_; }
  int zeros_before() const { return zeros_; }
  bool overrun() const { return overrun_; }
  bool error() const { return error_ || overrun_; }
  void set_error() { error_ = true; }
  void clear_error() { error_ = false; }

 private:
  void advance_byte() {
    if (cur_byte_ == 0x00)
      zeros_ = zeros_ < 2 ? zeros_ + 1 : 2;
    else
      zeros_ = 0;
    ++cur_;
    if (cur_ >= end_) return;
    cur_byte_ = mem_->read8(cur_);
    if (zeros_ >= 2 && cur_byte_ == 0x03) {
      zeros_ = 0;
      ++cur_;
      if (cur_ >= end_) return;
      cur_byte_ = mem_->read8(cur_);
    }
  }

  // last non-zero byte that is no emulation prevention byte
  void find_stop() {
    if (stop_found_) return;
    stop_found_ = true;
    has_stop_ = false;
    uint64_t a = end_;
    while (a > start_) {
      --a;
      uint8_t b = mem_->read8(a);
      if (b == 0) continue;
      if (b == 0x03 && a >= start_ + 2 && mem_->read8(a - 1) == 0 && mem_->read8(a - 2) == 0) continue;
      stop_byte_ = a;
      int k = 7;
      while (!((b >> (7 - k)) & 1)) --k;
      stop_bit_ = k;
      has_stop_ = true;
      break;
    }
  }

  const MemReader* mem_ = nullptr;
  uint64_t start_ = 0, cur_ = 0, end_ = 0;
  int bit_ = 0;
  int zeros_ = 0;
  uint8_t cur_byte_ = 0;
  bool overrun_ = false, error_ = false;
  uint64_t bits_consumed_ = 0;
  bool stop_found_ = false, has_stop_ = false;
  uint64_t stop_byte_ = 0;
  int stop_bit_ = 0;
};

}  // namespace hv
