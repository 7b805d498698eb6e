// The expected bit stream is the RBSP each case was built from, escaped with
// ITU-T H.264, clause 7.4.1, or stuffed with ITU-T T.81, clause F.1.2.3.
#include <cstdint>
#include <cstdio>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "hv_bitreader.h"
#include "svdpi.h"

namespace {

constexpr uint64_t kMemBase = 0x5a00000000ull;
constexpr uint32_t kMemSize = 1u << 20;

enum Mode { kH264 = 0, kJpeg = 1, kRaw = 2 };

struct Case {
  int mode = kH264;
  uint64_t start = 0;  // data address
  int bit = 0;
  uint64_t end = 0;
  std::vector<uint8_t> bits;  // expected bits from the first data bit on
  std::vector<uint8_t> lead;  // expected bits of the first byte before the first data bit
  int64_t stop = -1;          // bit index of the last one bit
  std::vector<uint8_t> stored;  // search cases: bytes from the data address to the end
  bool partial_end = false;     // the data ends inside a marker
  int64_t limit = 0;            // JPEG: bit of the first marker from the window start, or the end
};

enum Find { kFindStart = 0, kFindSlice = 1, kFindResync = 2, kFindJpeg = 3 };

std::mt19937_64 rng;
std::vector<uint8_t> mem(kMemSize);
constexpr uint32_t kLowSize = 4096;
std::vector<uint8_t> low_mem(kLowSize);
int low_addr_seen[2];
int low_kept_seen = 0;
int low_jpeg_seen[2];
int marker_limit_seen = 0;
Case cur;
int epb_offset_seen[16];
int ff00_split_seen = 0;
// coverage of the markers found, over beat offsets and splits
int start_offset_seen[16];
int jpeg_offset_seen[16];
int resync_bit_seen[8];
int beat_split_seen[3];
int word_split_seen[3];
int fill_seen = 0;
// JPEG markers found: RST0 to RST7, then EOI, and markers across the beat of a 64-bit bus
int jpeg_code_seen[9];
int half_beat_split_seen = 0;
int end_in_marker_seen = 0;
bool partial_end_pending = false;

uint32_t rnd(uint32_t n) { return n ? (uint32_t)(rng() % n) : 0; }

uint8_t skewed_byte(int mode) {
  uint32_t r = rnd(100);
  if (mode == kJpeg) {
    if (r < 35) return 0xff;
    if (r < 45) return 0x00;
    return (uint8_t)rnd(256);
  }
  if (r < 40) return 0x00;
  if (r < 55) return (uint8_t)rnd(4);
  return (uint8_t)rnd(256);
}

// Exp-Golomb codes of every length, to put long codes on every window edge
void append_ue_codes(std::vector<uint8_t>& bits, size_t nbits) {
  while (bits.size() < nbits) {
    int lz = (int)rnd(19);
    bits.insert(bits.end(), lz, 0);
    bits.push_back(1);
    for (int i = 0; i < lz; ++i) bits.push_back((uint8_t)rnd(2));
  }
}

std::vector<uint8_t> bits_to_bytes(const std::vector<uint8_t>& bits) {
  std::vector<uint8_t> out((bits.size() + 7) / 8, 0);
  for (size_t i = 0; i < bits.size(); ++i)
    if (bits[i]) out[i / 8] |= (uint8_t)(0x80 >> (i % 8));
  return out;
}

// H.264 clause 7.4.1: an emulation prevention byte follows two zero bytes
// when the next byte is 0x00 to 0x03.
std::vector<uint8_t> escape_h264(const std::vector<uint8_t>& rbsp) {
  std::vector<uint8_t> out;
  int zeros = 0;
  for (uint8_t b : rbsp) {
    if (zeros >= 2 && b <= 3) {
      out.push_back(3);
      zeros = 0;
    }
    out.push_back(b);
    zeros = b == 0 ? zeros + 1 : 0;
  }
  return out;
}

std::vector<uint8_t> escape_jpeg(const std::vector<uint8_t>& data) {
  std::vector<uint8_t> out;
  for (uint8_t b : data) {
    out.push_back(b);
    if (b == 0xff) out.push_back(0x00);
  }
  return out;
}

// search streams: MPEG-2 and MPEG-4 start codes, MPEG-4 resync markers and
// JPEG markers among damaged data, built bit by bit for the unaligned markers
void push_byte(std::vector<uint8_t>& bits, uint8_t b) {
  for (int k = 7; k >= 0; --k) bits.push_back((b >> k) & 1);
}

std::vector<uint8_t> build_search_stream(int kind) {
  std::vector<uint8_t> bits;
  partial_end_pending = false;
  if (kind == 9) {
    // a long run of damaged data before one start code
    int n = 2000 + (int)rnd(4000);
    for (int i = 0; i < n; ++i) push_byte(bits, (uint8_t)rnd(256));
    push_byte(bits, 0);
    push_byte(bits, 0);
    push_byte(bits, 1);
    push_byte(bits, 0xb3);
    for (int i = 0; i < 16; ++i) push_byte(bits, (uint8_t)rnd(256));
    return bits_to_bytes(bits);
  }
  size_t target = (size_t)(16 + rnd(900)) * 8;
  while (bits.size() < target) {
    uint32_t r = rnd(100);
    if (kind == 6) {
      if (r < 25) {
        while (bits.size() % 8) bits.push_back((uint8_t)rnd(2));
        if (rnd(3) == 0) push_byte(bits, 0);  // zero stuffing before the code
        push_byte(bits, 0);
        push_byte(bits, 0);
        push_byte(bits, 1);
        static const uint8_t edges[] = {0x00, 0x01, 0xaf, 0xb0, 0xb3, 0xb7, 0xb8, 0xff};
        uint32_t c = rnd(4);
        push_byte(bits, c == 0 ? (uint8_t)(1 + rnd(0xaf)) : c == 1 ? (uint8_t)(0xb0 + rnd(0x50))
                        : c == 2 ? edges[rnd(8)] : (uint8_t)rnd(256));
      } else {
        int n = 1 + (int)rnd(40);
        for (int i = 0; i < n; ++i) push_byte(bits, skewed_byte(kRaw));
      }
    } else if (kind == 7) {
      if (r < 20) {
        // a run of zeros then a one, at any bit, long enough or a near miss
        int run = 10 + (int)rnd(16);
        bits.insert(bits.end(), run, 0);
        bits.push_back(1);
      } else if (r < 25) {
        while (bits.size() % 8) bits.push_back(0);
        push_byte(bits, 0);
        push_byte(bits, 0);
        push_byte(bits, 1);
        push_byte(bits, (uint8_t)rnd(256));
      } else {
        int n = 1 + (int)rnd(200);
        for (int i = 0; i < n; ++i) bits.push_back(rnd(3) == 0 ? 1 : 0);
      }
    } else {
      if (r < 25) {
        // a marker, sometimes behind fill bytes
        while (bits.size() % 8) bits.push_back((uint8_t)rnd(2));
        int fill = rnd(3) == 0 ? 1 + (int)rnd(3) : 0;
        for (int i = 0; i < fill; ++i) push_byte(bits, 0xff);
        push_byte(bits, 0xff);
        uint32_t c = rnd(4);
        push_byte(bits, c == 0 ? (uint8_t)(0xd0 + rnd(8)) : c == 1 ? 0xd9 : (uint8_t)(1 + rnd(0xfe)));
      } else {
        // entropy-coded data, stuffed
        std::vector<uint8_t> data;
        int n = 1 + (int)rnd(40);
        for (int i = 0; i < n; ++i) data.push_back(skewed_byte(kJpeg));
        while (bits.size() % 8) bits.push_back((uint8_t)rnd(2));
        for (uint8_t b : escape_jpeg(data)) push_byte(bits, b);
      }
    }
  }
  while (bits.size() % 8) bits.push_back(0);
  std::vector<uint8_t> stored = bits_to_bytes(bits);

  // an end inside a marker
  partial_end_pending = rnd(4) == 0;
  if (partial_end_pending) {
    if (kind == 8) {
      stored.push_back(0xff);
      if (rnd(2)) stored.push_back(0xff);
    } else if (kind == 7) {
      stored.push_back(0);
      stored.push_back(0);
      if (rnd(2)) stored.push_back(0);
    } else {
      stored.push_back(0);
      stored.push_back(0);
      if (rnd(2)) stored.push_back(1);
    }
  }
  return stored;
}

// bytes as the window sees them, with the raw index of each
std::vector<uint8_t> unstuff(const std::vector<uint8_t>& stored, int mode, std::vector<size_t>* raw_index) {
  std::vector<uint8_t> out;
  raw_index->clear();
  for (size_t i = 0; i < stored.size(); ++i) {
    if (mode == kJpeg && stored[i] == 0 && i > 0 && stored[i - 1] == 0xff) continue;
    out.push_back(stored[i]);
    raw_index->push_back(i);
  }
  return out;
}

// The view of JPEG data ends at the first marker from the window start, a 0xff
// followed by a byte other than 0x00 (ITU-T T.81, clause B.1.1.2), or at the end.
void set_limit(size_t window_from) {
  cur.limit = (int64_t)cur.bits.size();
  if (cur.mode != kJpeg || cur.stored.empty()) return;
  std::vector<size_t> raw_index;
  std::vector<uint8_t> rbsp = unstuff(cur.stored, cur.mode, &raw_index);
  for (size_t r = window_from; r < rbsp.size(); ++r) {
    size_t i = raw_index[r];
    if (cur.stored[i] == 0xff && i + 1 < cur.stored.size() && cur.stored[i + 1] != 0) {
      cur.limit = (int64_t)r * 8 - cur.bit;
      marker_limit_seen++;
      return;
    }
  }
}

}  // namespace

extern "C" {

void tb_seed(int seed) {
  rng.seed((uint64_t)seed * 0x9e3779b97f4a7c15ull + 1);
  for (auto& b : mem) b = (uint8_t)rnd(256);
  for (auto& b : low_mem) b = (uint8_t)rnd(256);
}

int tb_rand(int n) { return (int)rnd((uint32_t)n); }

// kind: 0 H.264 bytes, 1 JPEG bytes, 2 raw bytes, 3 H.264 Exp-Golomb codes,
// 4 long H.264 stream, 5 short H.264 stream, 10 H.264 data at address 0 or 1,
// 11 JPEG data at address 0 or 1
void tb_new_search_case(int kind, int* mode, long long* addr, int* bit, long long* end_addr);
void tb_new_low_case(int* mode, long long* addr, int* bit, long long* end_addr);
void tb_new_low_jpeg_case(int* mode, long long* addr, int* bit, long long* end_addr);

void tb_new_case(int kind, int* mode, long long* addr, int* bit, long long* end_addr) {
  if (kind == 10) {
    tb_new_low_case(mode, addr, bit, end_addr);
    return;
  }
  if (kind == 11) {
    tb_new_low_jpeg_case(mode, addr, bit, end_addr);
    return;
  }
  if (kind >= 6) {
    tb_new_search_case(kind, mode, addr, bit, end_addr);
    return;
  }
  cur = Case();
  int mode_sel = kind == 1 ? kJpeg : kind == 2 ? kRaw : kH264;
  cur.mode = mode_sel;
  size_t payload_bytes = kind == 4 ? 2800 + rnd(600) : kind == 5 ? 24 + rnd(32) : 8 + rnd(500);

  // rbsp of the whole unit: header bits, data bits, stop bit and alignment
  std::vector<uint8_t> rbsp_bits;
  int header_bits = 8 + (int)rnd(40);
  for (int i = 0; i < header_bits; ++i) rbsp_bits.push_back((uint8_t)rnd(2));
  rbsp_bits[1] = 1;  // non-zero unit header
  if (rnd(3) == 0) {
    // zero bytes around the data start exercise the history before it
    for (int i = std::max(8, header_bits - 16); i < header_bits; ++i) rbsp_bits[i] = 0;
  }
  if (kind == 3) {
    append_ue_codes(rbsp_bits, rbsp_bits.size() + payload_bytes * 8);
  } else {
    size_t first = rbsp_bits.size();
    while (rbsp_bits.size() < first + payload_bytes * 8) {
      uint8_t b = skewed_byte(mode_sel);
      for (int k = 7; k >= 0; --k) rbsp_bits.push_back((b >> k) & 1);
    }
  }
  rbsp_bits.push_back(1);
  while (rbsp_bits.size() % 8) rbsp_bits.push_back(0);
  std::vector<uint8_t> rbsp = bits_to_bytes(rbsp_bits);

  std::vector<uint8_t> stored;
  if (mode_sel == kH264)
    stored = escape_h264(rbsp);
  else if (mode_sel == kJpeg)
    stored = escape_jpeg(rbsp);
  else
    stored = rbsp;

  // place it at a random offset, after a start code
  uint64_t off = 64 + rnd(kMemSize - (uint32_t)stored.size() - 256);
  if (rnd(4) == 0) off = (off & ~15ull) + rnd(3);  // start near a beat boundary
  mem[off - 3] = 0;
  mem[off - 2] = 0;
  mem[off - 1] = 1;
  for (size_t i = 0; i < stored.size(); ++i) mem[off + i] = stored[i];
  uint64_t nal = kMemBase + off;

  // first data bit as stored, from the reference bit reader
  uint64_t data_addr;
  int data_bit;
  if (mode_sel == kH264) {
    hv::SpanMem span(stored.data(), stored.size(), nal);
    hv::BitReader br(&span, nal, nal + stored.size());
    br.u(header_bits);
    data_addr = br.pos_byte();
    data_bit = br.pos_bit();
  } else {
    // stuffing is whole bytes, so a bit index maps to a stored byte directly
    int byte = header_bits / 8;
    size_t s = 0;
    for (int i = 0; i < byte; ++i) s += (mode_sel == kJpeg && rbsp[i] == 0xff) ? 2 : 1;
    data_addr = nal + s;
    data_bit = header_bits % 8;
  }
  cur.start = data_addr;
  cur.bit = data_bit;
  cur.end = nal + stored.size();
  cur.limit = (int64_t)(rbsp_bits.size() - header_bits);
  cur.bits.assign(rbsp_bits.begin() + header_bits, rbsp_bits.end());
  cur.lead.assign(rbsp_bits.begin() + header_bits - data_bit, rbsp_bits.begin() + header_bits);
  for (int64_t i = (int64_t)cur.bits.size() - 1; i >= 0; --i)
    if (cur.bits[i]) {
      cur.stop = i;
      break;
    }

  // coverage of the removal patterns over beat offsets
  for (size_t i = 2; i < stored.size(); ++i) {
    uint64_t a = nal + i;
    if (a < cur.start || a >= cur.end) continue;
    if (mode_sel == kH264 && stored[i] == 3 && stored[i - 1] == 0 && stored[i - 2] == 0)
      epb_offset_seen[a & 15]++;
    if (mode_sel == kJpeg && stored[i] == 0 && stored[i - 1] == 0xff && (a & 15) == 0) ff00_split_seen++;
  }

  *mode = mode_sel;
  *addr = (long long)cur.start;
  *bit = cur.bit;
  *end_addr = (long long)cur.end;
}

// the byte of memory at an address, random outside the model's range
int tb_mem(long long addr) {
  uint64_t a = (uint64_t)addr;
  if (a < kLowSize) return low_mem[a];
  if (a < kMemBase || a >= kMemBase + kMemSize) return (int)(a * 2654435761u >> 24) & 0xff;
  return mem[a - kMemBase];
}

int tb_total_bits() { return (int)cur.bits.size(); }
int tb_limit_bits() { return (int)cur.limit; }
int tb_stop_bit() { return (int)cur.stop; }
// 32 expected bits from a position, which may lie in the first byte before the
// first data bit, zeros past the end
int tb_exp_word(int pos) {
  uint32_t w = 0;
  for (int i = 0; i < 32; ++i) {
    int64_t p = (int64_t)pos + i;
    int b = 0;
    if (p < 0) {
      int64_t q = (int64_t)cur.lead.size() + p;
      b = q >= 0 ? cur.lead[q] : 0;
    } else if ((size_t)p < cur.bits.size()) {
      b = cur.bits[p];
    }
    w = (w << 1) | (uint32_t)b;
  }
  return (int)w;
}

// 64 expected bits from a position, zeros past the end
long long tb_exp_window(int pos) {
  uint64_t w = 0;
  for (int i = 0; i < 64; ++i) {
    size_t p = (size_t)pos + i;
    w = (w << 1) | (p < cur.bits.size() ? cur.bits[p] : 0);
  }
  return (long long)w;
}

// ue(v) and se(v) at a position (ITU-T H.264, clauses 9.1 and 9.1.1)
void tb_exp_golomb(int pos, int* valid, int* len, int* ue, int* se) {
  auto bit = [&](size_t p) -> int { return p < cur.bits.size() ? cur.bits[p] : 0; };
  int lz = 0;
  while (lz < 16 && bit(pos + lz) == 0) ++lz;
  *valid = lz < 16;
  *len = 2 * lz + 1;
  if (lz >= 16) return;
  uint32_t suffix = 0;
  for (int i = 0; i < lz; ++i) suffix = (suffix << 1) | bit(pos + lz + 1 + i);
  uint32_t k = (1u << lz) - 1 + suffix;
  *ue = (int)k;
  *se = (k & 1) ? (int)((k + 1) / 2) : -(int)(k / 2);
}

int tb_coverage_ok() {
  int ok = 1;
  for (int i = 0; i < 16; ++i)
    if (!epb_offset_seen[i]) {
      printf("coverage: no emulation prevention byte at beat offset %d\n", i);
      ok = 0;
    }
  if (!ff00_split_seen) {
    printf("coverage: no 0xff00 split across beats\n");
    ok = 0;
  }
  return ok;
}
}

extern "C" {

// kind 10: H.264 data at address 0 or 1. The bytes before address 0 count as
// non-zero, so the removal starts with no zero byte seen, or with the byte at
// address 0 when the data starts at address 1. The expected RBSP comes from
// the NAL unit loop of ITU-T H.264, clause 7.3.1, run over the stored bytes.
void tb_new_low_case(int* mode, long long* addr, int* bit, long long* end_addr) {
  cur = Case();
  cur.mode = kH264;
  uint64_t start = rnd(2);
  size_t n = 8 + rnd(200);
  // starts that only the lead-in decides
  static const std::vector<std::vector<uint8_t>> heads = {
      {0x03, 0x01}, {0x00, 0x03, 0x02}, {0x00, 0x00, 0x03, 0x01}, {0x03, 0x00, 0x00, 0x03, 0x00}};
  std::vector<uint8_t> stored = heads[rnd((uint32_t)heads.size())];
  while (stored.size() < n) stored.push_back(skewed_byte(kH264));
  stored.push_back(0x80);
  std::vector<uint8_t> raw;
  if (start == 1) {
    low_mem[0] = rnd(2) ? 0x00 : (uint8_t)(1 + rnd(255));
    raw.push_back(low_mem[0]);
  }
  for (size_t i = 0; i < stored.size(); ++i) low_mem[start + i] = stored[i];
  raw.insert(raw.end(), stored.begin(), stored.end());
  std::vector<uint8_t> rbsp;
  for (size_t i = 0; i < raw.size(); ++i) {
    if (i + 2 < raw.size() && raw[i] == 0 && raw[i + 1] == 0 && raw[i + 2] == 3) {
      if (i >= start) rbsp.push_back(raw[i]);
      if (i + 1 >= start) rbsp.push_back(raw[i + 1]);
      i += 2;
      continue;
    }
    if (i >= start) rbsp.push_back(raw[i]);
  }
  // a three byte at the start that a zero lead-in before address 0 would have removed
  bool lead_zero = start == 1 && raw[0] == 0;
  if (stored[0] == 3 || (stored[0] == 0 && stored[1] == 3 && (start == 0 || lead_zero))) low_kept_seen++;
  low_addr_seen[start]++;
  cur.bit = (int)rnd(8);
  for (size_t i = (size_t)cur.bit; i < rbsp.size() * 8; ++i)
    cur.bits.push_back((rbsp[i / 8] >> (7 - i % 8)) & 1);
  for (int i = 0; i < cur.bit; ++i) cur.lead.push_back((rbsp[0] >> (7 - i)) & 1);
  for (int64_t i = (int64_t)cur.bits.size() - 1; i >= 0; --i)
    if (cur.bits[i]) {
      cur.stop = i;
      break;
    }
  cur.start = start;
  cur.end = start + stored.size();
  cur.limit = (int64_t)cur.bits.size();
  *mode = cur.mode;
  *addr = (long long)cur.start;
  *bit = cur.bit;
  *end_addr = (long long)cur.end;
}

// kind 11: JPEG scan data at address 0 or 1 that starts with a 0x00 byte. No
// byte lies before address 0, so the first 0x00 is data. At address 1 the byte
// at address 0 is not 0xff, so the first 0x00 is data there too.
void tb_new_low_jpeg_case(int* mode, long long* addr, int* bit, long long* end_addr) {
  cur = Case();
  cur.mode = kJpeg;
  uint64_t start = rnd(2);
  size_t n = 8 + rnd(200);
  std::vector<uint8_t> data = {0x00};
  while (data.size() < n) data.push_back(skewed_byte(kJpeg));
  data.push_back(0x80);
  std::vector<uint8_t> stored = escape_jpeg(data);
  if (start == 1) low_mem[0] = rnd(2) ? 0x00 : (uint8_t)rnd(0xff);
  for (size_t i = 0; i < stored.size(); ++i) low_mem[start + i] = stored[i];
  low_jpeg_seen[start]++;
  cur.bit = (int)rnd(8);
  for (size_t i = (size_t)cur.bit; i < data.size() * 8; ++i)
    cur.bits.push_back((data[i / 8] >> (7 - i % 8)) & 1);
  for (int i = 0; i < cur.bit; ++i) cur.lead.push_back((data[0] >> (7 - i)) & 1);
  for (int64_t i = (int64_t)cur.bits.size() - 1; i >= 0; --i)
    if (cur.bits[i]) {
      cur.stop = i;
      break;
    }
  cur.start = start;
  cur.end = start + stored.size();
  cur.limit = (int64_t)cur.bits.size();
  *mode = cur.mode;
  *addr = (long long)cur.start;
  *bit = cur.bit;
  *end_addr = (long long)cur.end;
}

int tb_low_coverage_ok() {
  if (!low_addr_seen[0] || !low_addr_seen[1] || !low_kept_seen || !low_jpeg_seen[0] ||
      !low_jpeg_seen[1]) {
    printf("coverage: data at address 0 %d, at address 1 %d, three bytes kept at the start %d, "
           "JPEG data at address 0 %d and 1 %d\n",
           low_addr_seen[0], low_addr_seen[1], low_kept_seen, low_jpeg_seen[0], low_jpeg_seen[1]);
    return 0;
  }
  return 1;
}

// kind: 6 start codes, 7 resync markers, 8 JPEG markers, 9 damaged data before a start code
void tb_new_search_case(int kind, int* mode, long long* addr, int* bit, long long* end_addr) {
  cur = Case();
  cur.mode = kind == 8 ? kJpeg : kRaw;
  cur.stored = build_search_stream(kind);
  cur.partial_end = partial_end_pending;
  uint64_t off = 64 + rnd(kMemSize - (uint32_t)cur.stored.size() - 256);
  mem[off - 3] = 0;
  mem[off - 2] = 0;
  mem[off - 1] = 1;
  for (size_t i = 0; i < cur.stored.size(); ++i) mem[off + i] = cur.stored[i];
  cur.start = kMemBase + off;
  cur.end = cur.start + cur.stored.size();
  cur.bit = (int)rnd(8);

  std::vector<size_t> raw_index;
  std::vector<uint8_t> rbsp = unstuff(cur.stored, cur.mode, &raw_index);
  for (size_t i = (size_t)cur.bit; i < rbsp.size() * 8; ++i)
    cur.bits.push_back((rbsp[i / 8] >> (7 - i % 8)) & 1);
  for (int i = 0; i < cur.bit; ++i) cur.lead.push_back((rbsp[0] >> (7 - i)) & 1);
  for (int64_t i = (int64_t)cur.bits.size() - 1; i >= 0; --i)
    if (cur.bits[i]) {
      cur.stop = i;
      break;
    }
  set_limit(0);

  *mode = cur.mode;
  *addr = (long long)cur.start;
  *bit = cur.bit;
  *end_addr = (long long)cur.end;
}

// The first marker from a bit position of the expected stream, found on the
// stored bytes. Byte codes begin on a byte boundary at or after the position
// and a resync marker's zeros all lie at or after it. A JPEG search that does
// not keep the marker starts at the view's end marker when the position lies
// beyond it.
void tb_search(int pos, int kind, int zeros, int keep, int* found, int* code, int* new_pos) {
  const std::vector<uint8_t>& st = cur.stored;
  std::vector<size_t> raw_index;
  std::vector<uint8_t> rbsp = unstuff(st, cur.mode, &raw_index);
  std::vector<int64_t> rbsp_of_raw(st.size(), -1);
  for (size_t i = 0; i < raw_index.size(); ++i) rbsp_of_raw[raw_index[i]] = (int64_t)i;
  int64_t from = (int64_t)cur.bit + pos;  // bits from the data address
  if (cur.mode == kJpeg && !keep && pos > cur.limit) from = cur.limit + cur.bit;
  int64_t end_bits = (int64_t)rbsp.size() * 8;
  *found = 0;
  *code = 0;
  *new_pos = (int)(end_bits - cur.bit);
  set_limit(rbsp.size());
  if (kind == kFindResync) {
    std::vector<uint8_t> b;
    for (uint8_t x : st)
      for (int k = 7; k >= 0; --k) b.push_back((x >> k) & 1);
    int64_t run = 0;
    for (int64_t q = from; q < (int64_t)b.size(); ++q) {
      if (b[q] == 0) {
        ++run;
        continue;
      }
      if (run >= zeros) {
        *found = 1;
        *new_pos = (int)((keep ? q - zeros : q + 1) - cur.bit);
        uint64_t first = (cur.start & 15) * 8 + (uint64_t)(q - zeros);
        resync_bit_seen[first & 7]++;
        if (first / 128 != (first + zeros) / 128) beat_split_seen[2]++;
        if (first / 32 != (first + zeros) / 32) word_split_seen[2]++;
        return;
      }
      run = 0;
    }
    if (cur.partial_end) end_in_marker_seen++;
    return;
  }
  for (size_t i = 0; i < st.size(); ++i) {
    int64_t r = rbsp_of_raw[i];
    if (r < 0 || r * 8 < from) continue;
    int len = 0;
    uint8_t c = 0;
    if (kind == kFindJpeg) {
      if (i + 1 < st.size() && st[i] == 0xff && st[i + 1] != 0 && st[i + 1] != 0xff) {
        len = 2;
        c = st[i + 1];
      }
    } else if (i + 3 < st.size() && st[i] == 0 && st[i + 1] == 0 && st[i + 2] == 1) {
      c = st[i + 3];
      if (kind == kFindStart || (c >= 0x01 && c <= 0xaf)) len = 4;
    }
    if (len == 0) continue;
    uint64_t a = cur.start + i;
    int k = kind == kFindJpeg ? 1 : 0;
    (k ? jpeg_offset_seen : start_offset_seen)[a & 15]++;
    if ((a & 15) + len > 16) beat_split_seen[k]++;
    if ((a & 3) + len > 4) word_split_seen[k]++;
    if (k && i > 0 && st[i - 1] == 0xff) fill_seen++;
    if (k && c >= 0xd0 && c <= 0xd9 && c != 0xd8) jpeg_code_seen[c == 0xd9 ? 8 : c - 0xd0]++;
    if (k && (a & 7) + len > 8) half_beat_split_seen++;
    *found = 1;
    *code = c;
    *new_pos = (int)((keep ? r * 8 : (r + len) * 8) - cur.bit);
    set_limit((size_t)(keep ? r : r + len));
    return;
  }
  if (cur.partial_end) end_in_marker_seen++;
}

int tb_search_coverage_ok() {
  int ok = 1;
  for (int i = 0; i < 16; ++i) {
    if (!start_offset_seen[i]) {
      printf("coverage: no start code at beat offset %d\n", i);
      ok = 0;
    }
    if (!jpeg_offset_seen[i]) {
      printf("coverage: no JPEG marker at beat offset %d\n", i);
      ok = 0;
    }
  }
  for (int i = 0; i < 8; ++i)
    if (!resync_bit_seen[i]) {
      printf("coverage: no resync marker found at bit %d\n", i);
      ok = 0;
    }
  static const char* names[] = {"start code", "JPEG marker", "resync marker"};
  for (int i = 0; i < 3; ++i)
    if (!beat_split_seen[i] || !word_split_seen[i]) {
      printf("coverage: no %s found split across beats and words\n", names[i]);
      ok = 0;
    }
  for (int i = 0; i < 9; ++i)
    if (!jpeg_code_seen[i]) {
      printf("coverage: no JPEG marker %s found\n", i == 8 ? "EOI" : ("RST" + std::to_string(i)).c_str());
      ok = 0;
    }
  if (!half_beat_split_seen) {
    printf("coverage: no JPEG marker found across a 64-bit beat\n");
    ok = 0;
  }
  if (!fill_seen || !end_in_marker_seen || !marker_limit_seen) {
    printf("coverage: fill bytes %d, ends inside a marker %d, views ended by a marker %d\n",
           fill_seen, end_in_marker_seen, marker_limit_seen);
    ok = 0;
  }
  return ok;
}
}
