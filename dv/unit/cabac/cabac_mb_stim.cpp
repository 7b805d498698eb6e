// Random CABAC I slices for the macroblock testbench. The macroblock layer is
// written with the syntax of ITU-T H.264, clause 7.3.5, the binarizations of
// clause 9.3.2 and the ctxIdxInc rules of clause 9.3.3.1.1, on the model's
// encoder and contexts.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "cabac_res_enc.h"
#include "hv_cabac.h"
#include "hv_driver.h"
#include "hv_model.h"
#include "hv_syntax.h"
#include "svdpi.h"

namespace {

using cabac_tb::Block;

constexpr uint64_t kMemBase = 0x2b00000000ull;
enum Kind { kI4x4 = 0, kI8x8 = 1, kI16x16 = 2, kIpcm = 3 };

struct Mb {
  int kind = kI4x4;
  int t8 = 0;
  int i16 = 0;
  int prev[16] = {0};
  int rem[16] = {0};
  int chroma = 0;
  int cbp_luma = 0;
  int cbp_chroma = 0;
  int qp_delta = 0;
  int qp = 26;
  int slice = 0;
  int field = 0;
  bool end_of_slice = false;
  Block blk[27];  // by syntax slot
  int cbf[27] = {0};
  uint8_t pcm[384];
};

struct Slice {
  int first = 0, count = 0, qp = 26;
  uint64_t addr = 0, end = 0;
};

std::mt19937_64 rng;
uint32_t rnd(uint32_t n) { return n ? (uint32_t)(rng() % n) : 0; }

int width = 1, height = 1, mono = 0, t8_mode = 0, field = 0;
std::vector<Mb> mbs;
std::vector<Slice> slices;
std::vector<uint8_t> mem;
hv::CabacCtx ctx[hv::CABAC_NUM_CTX];
int mismatches = 0;
uint64_t records_checked = 0, blocks_checked = 0;

std::vector<uint8_t> escape(const std::vector<uint8_t>& rbsp) {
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

// luma4x4BlkIdx of block column x and row y
int blk_at(int x, int y) { return 8 * (y / 2) + 4 * (x / 2) + 2 * (y % 2) + x % 2; }

// neighbour macroblock in the same slice, or null
const Mb* neighbour(int addr, int dx, int dy) {
  int x = addr % width + dx, y = addr / width + dy;
  if (x < 0 || y < 0) return nullptr;
  int n = y * width + x;
  if (mbs[n].slice != mbs[addr].slice) return nullptr;
  return &mbs[n];
}

// coded_block_flag of a block of a neighbour, by syntax slot, clause 9.3.3.1.1.9
int nbr_cbf(const Mb* n, int slot) {
  if (!n) return 1;
  if (n->kind == kIpcm) return 1;
  if (slot >= 1 && slot <= 16 && n->t8) return (n->cbp_luma >> ((slot - 1) / 4)) & 1;
  return n->cbf[slot];
}

int cbf_inc(int addr, const Mb& m, int slot) {
  const Mb* left = neighbour(addr, -1, 0);
  const Mb* above = neighbour(addr, 0, -1);
  int a, b;
  if (slot == 0) {
    a = nbr_cbf(left, 0);
    b = nbr_cbf(above, 0);
  } else if (slot <= 16) {
    int blk = slot - 1, x = (blk & 1) | ((blk >> 1) & 2), y = ((blk >> 1) & 1) | ((blk >> 2) & 2);
    a = x > 0 ? m.cbf[1 + blk_at(x - 1, y)] : nbr_cbf(left, 1 + blk_at(3, y));
    b = y > 0 ? m.cbf[1 + blk_at(x, y - 1)] : nbr_cbf(above, 1 + blk_at(x, 3));
  } else if (slot <= 18) {
    a = nbr_cbf(left, slot);
    b = nbr_cbf(above, slot);
  } else {
    int base = slot >= 23 ? 23 : 19, i = slot - base, x = i & 1, y = i >> 1;
    a = x ? m.cbf[slot - 1] : nbr_cbf(left, base + 1 + 2 * y);
    b = y ? m.cbf[slot - 2] : nbr_cbf(above, base + 2 + x);
  }
  return a + 2 * b;
}

int random_level() {
  uint32_t r = rnd(100);
  int mag = r < 60 ? 1 : r < 85 ? 2 + rnd(4) : r < 97 ? 6 + rnd(20) : 26 + rnd(3000);
  return rnd(2) ? -mag : mag;
}

Block make_block(int cat) {
  static const int kMax[6] = {16, 15, 16, 4, 15, 64};
  Block b;
  b.cat = cat;
  b.field = field;
  b.max_coeff = kMax[cat];
  b.coef.assign(b.max_coeff, 0);
  int density = rnd(4);
  for (int i = 0; i < b.max_coeff && density; ++i)
    if (density == 3 || rnd(4) < (uint32_t)density) b.coef[i] = random_level();
  if (cat == 5) {
    bool any = false;
    for (int v : b.coef) any = any || v;
    if (!any) b.coef[rnd(64)] = random_level();
  }
  return b;
}

void encode_mb(hv::CabacEncoder& enc, int addr, int& qp, const Mb* prev) {
  Mb& m = mbs[addr];
  const Mb* left = neighbour(addr, -1, 0);
  const Mb* above = neighbour(addr, 0, -1);

  // mb_type, table 9-36 and clause 9.3.3.1.1.3
  auto not_nxn = [](const Mb* n) { return n && n->kind != kI4x4 && n->kind != kI8x8; };
  enc.decision(ctx[3 + not_nxn(left) + not_nxn(above)], m.kind == kI16x16 || m.kind == kIpcm);
  if (m.kind == kIpcm) {
    enc.terminate(1);
    while (!enc.byte_aligned()) enc.put_bits(0, 1);
    for (int k = 0; k < (mono ? 256 : 384); ++k) enc.put_bits(m.pcm[k], 8);
    enc.start();
    m.qp = qp;
    return;
  }
  if (m.kind == kI16x16) {
    enc.terminate(0);
    enc.decision(ctx[6], m.cbp_luma != 0);
    enc.decision(ctx[7], m.cbp_chroma != 0);
    if (m.cbp_chroma) enc.decision(ctx[8], m.cbp_chroma == 2);
    enc.decision(ctx[9], m.i16 >> 1);
    enc.decision(ctx[10], m.i16 & 1);
  } else {
    if (t8_mode) {
      int inc = (left && left->t8) + (above && above->t8);
      enc.decision(ctx[399 + inc], m.t8);
    }
    for (int k = 0; k < (m.t8 ? 4 : 16); ++k) {
      enc.decision(ctx[68], m.prev[k]);
      if (!m.prev[k])
        for (int b = 0; b < 3; ++b) enc.decision(ctx[69], (m.rem[k] >> b) & 1);
    }
  }
  if (!mono) {
    auto nz = [](const Mb* n) { return n && n->kind != kIpcm && n->chroma != 0; };
    int c0 = 64 + nz(left) + nz(above);
    for (int b = 0; b < 3; ++b) {
      int bit = m.chroma > b;
      enc.decision(ctx[b == 0 ? c0 : 67], bit);
      if (!bit) break;
    }
  }
  if (m.kind != kI16x16) {
    // coded_block_pattern prefix and suffix, clause 9.3.3.1.1.4
    auto luma_zero = [](const Mb* n, int b8) { return n && n->kind != kIpcm && !((n->cbp_luma >> b8) & 1); };
    for (int b8 = 0; b8 < 4; ++b8) {
      int a = (b8 & 1) ? !((m.cbp_luma >> (b8 - 1)) & 1) : luma_zero(left, b8 + 1);
      int b = (b8 & 2) ? !((m.cbp_luma >> (b8 - 2)) & 1) : luma_zero(above, b8 + 2);
      enc.decision(ctx[73 + a + 2 * b], (m.cbp_luma >> b8) & 1);
    }
    if (!mono) {
      auto coded = [](const Mb* n, int two) {
        return n && (n->kind == kIpcm || (two ? n->cbp_chroma == 2 : n->cbp_chroma != 0));
      };
      enc.decision(ctx[77 + coded(left, 0) + 2 * coded(above, 0)], m.cbp_chroma != 0);
      if (m.cbp_chroma) enc.decision(ctx[81 + coded(left, 1) + 2 * coded(above, 1)], m.cbp_chroma == 2);
    }
  }
  bool has_residual = m.kind == kI16x16 || m.cbp_luma || m.cbp_chroma;
  if (has_residual) {
    // mb_qp_delta, unary of the mapped value, clause 9.3.3.1.1.5
    int prev_nz = prev && prev->kind != kIpcm && (prev->kind == kI16x16 || prev->cbp_luma || prev->cbp_chroma) &&
                  prev->qp_delta != 0;
    int mapped = m.qp_delta > 0 ? 2 * m.qp_delta - 1 : -2 * m.qp_delta;
    for (int k = 0; k <= mapped; ++k) enc.decision(ctx[k == 0 ? 60 + prev_nz : k == 1 ? 62 : 63], k < mapped);
    qp = (qp + m.qp_delta + 52) % 52;
  } else {
    m.qp_delta = 0;
  }
  m.qp = qp;

  // residual in syntax order
  for (int slot = 0; slot < 27; ++slot) m.cbf[slot] = 0;
  for (int slot = 0; slot < 27; ++slot) {
    bool present;
    if (slot == 0)
      present = m.kind == kI16x16;
    else if (slot <= 16)
      present = ((m.cbp_luma >> ((slot - 1) / 4)) & 1) && (!m.t8 || (slot - 1) % 4 == 0);
    else if (slot <= 18)
      present = !mono && m.cbp_chroma != 0;
    else
      present = !mono && m.cbp_chroma == 2;
    if (!present) continue;
    Block& b = m.blk[slot];
    if (b.cat != 5) b.cbf_inc = cbf_inc(addr, m, slot);
    cabac_tb::encode_block(enc, ctx, b);
    bool any = false;
    for (int v : b.coef) any = any || v;
    m.cbf[slot] = any;
    if (b.cat == 5)
      for (int k = 0; k < 4; ++k) m.cbf[slot + k] = 1;
  }
}

void random_mb(Mb& m) {
  uint32_t r = rnd(100);
  m = Mb();
  m.kind = r < 8 ? kIpcm : r < 40 ? kI16x16 : (t8_mode && rnd(2)) ? kI8x8 : kI4x4;
  m.t8 = m.kind == kI8x8;
  m.i16 = rnd(4);
  for (int k = 0; k < 16; ++k) {
    m.prev[k] = rnd(2);
    m.rem[k] = m.prev[k] ? 0 : rnd(8);
  }
  if (m.kind != kI4x4 && m.kind != kI8x8)
    for (int k = 0; k < 16; ++k) m.prev[k] = m.rem[k] = 0;
  if (m.t8)
    for (int k = 4; k < 16; ++k) m.prev[k] = m.rem[k] = 0;
  m.chroma = mono ? 0 : rnd(4);
  m.cbp_luma = m.kind == kI16x16 ? (rnd(2) ? 15 : 0) : rnd(16);
  m.cbp_chroma = mono ? 0 : rnd(3);
  m.qp_delta = rnd(3) ? 0 : (int)rnd(52) - 26;
  for (int k = 0; k < 384; ++k) m.pcm[k] = rnd(256);
  if (m.kind == kIpcm) {
    m.chroma = m.cbp_luma = m.cbp_chroma = m.qp_delta = 0;
  }
  for (int slot = 0; slot < 27; ++slot) {
    int cat = slot == 0 ? 0 : slot <= 16 ? (m.t8 ? 5 : m.kind == kI16x16 ? 1 : 2) : slot <= 18 ? 3 : 4;
    m.blk[slot] = make_block(cat);
  }
}

int expected_sent(const Mb& m) {
  int sent = 0;
  if (m.kind == kIpcm) return mono ? 0xffff : 0x7f8ffff;
  for (int slot = 0; slot < 27; ++slot) {
    if (!m.cbf[slot]) continue;
    int blk = slot == 0 ? 16 : slot <= 16 ? slot - 1 : slot;
    sent |= 1 << blk;
  }
  return sent;
}

// expected blocks of the macroblock being checked, in output order
// CABAC frame and field pictures of a clip with the reference model's records
constexpr uint64_t kClipBase = 0x10000;
struct ClipBin {
  int addr, ctx, bin;
};
struct ClipPicture {
  hv::PictureJob job;
  std::vector<hv::MbRecord> mbs;
  std::vector<ClipBin> bins;
};
size_t clip_bin_pos = 0;
bool clip_mode = false;
bool clip_mbaff = false;  // keep only the MBAFF frames of a clip
std::vector<uint8_t> clip;
std::vector<ClipPicture> clip_pictures;
size_t clip_next = 0;
const ClipPicture* clip_pic = nullptr;
uint32_t clip_seen[27] = {0};
uint64_t clip_mbs_checked = 0;
uint64_t clip_wide_mvd = 0;  // neighbour abs_mvd values above 63 compared

std::vector<std::pair<int, std::vector<int>>> expect_blocks;
int checking_mb = -1;
size_t expect_pos = 0;

void build_expected(const Mb& m) {
  expect_blocks.clear();
  expect_pos = 0;
  if (m.kind == kIpcm) {
    for (int strip = 0; strip < 4; ++strip)
      for (int col = 0; col < 4; ++col) {
        std::vector<int> v(16);
        for (int r = 0; r < 4; ++r)
          for (int c = 0; c < 4; ++c) v[4 * r + c] = m.pcm[16 * (4 * strip + r) + 4 * col + c];
        expect_blocks.push_back({blk_at(col, strip), v});
      }
    if (!mono)
      for (int plane = 0; plane < 2; ++plane)
        for (int strip = 0; strip < 2; ++strip)
          for (int col = 0; col < 2; ++col) {
            std::vector<int> v(16);
            for (int r = 0; r < 4; ++r)
              for (int c = 0; c < 4; ++c) v[4 * r + c] = m.pcm[256 + 64 * plane + 8 * (4 * strip + r) + 4 * col + c];
            expect_blocks.push_back({19 + 4 * plane + 2 * strip + col, v});
          }
    return;
  }
  for (int slot = 0; slot < 27; ++slot) {
    if (!m.cbf[slot] || (m.t8 && slot >= 1 && slot <= 16 && (slot - 1) % 4)) continue;
    int want[64];
    cabac_tb::place_levels(m.blk[slot], want);
    int blk = slot == 0 ? 16 : slot <= 16 ? slot - 1 : slot;
    for (int q = 0; q < (m.blk[slot].cat == 5 ? 4 : 1); ++q)
      expect_blocks.push_back({blk + q, std::vector<int>(want + 16 * q, want + 16 * q + 16)});
  }
}


// lists of the two partitions of B mb_type 1 to 21, table 7-14, bit 0 for list 0
const int kBTypeLists[22][2] = {
    {0, 0}, {1, 0}, {2, 0}, {3, 0}, {1, 1}, {1, 1}, {2, 2}, {2, 2}, {1, 2}, {1, 2}, {2, 1},
    {2, 1}, {1, 3}, {1, 3}, {2, 3}, {2, 3}, {3, 1}, {3, 1}, {3, 2}, {3, 2}, {3, 3}, {3, 3},
};

bool clip_direct(const hv::MbRecord& m, int b8) {
  if (m.kind == hv::MB_B_SKIP) return true;
  if (m.kind != hv::MB_B) return false;
  return m.mb_type == 0 || (m.mb_type == 22 && m.sub_mb_type[b8] == 0);
}

bool clip_inter(const hv::MbRecord& m) { return m.kind == hv::MB_P || m.kind == hv::MB_B; }

uint32_t bits_at(const svBitVecVal* v, int lo, int width) {
  uint32_t out = 0;
  for (int k = 0; k < width; ++k) out |= ((v[(lo + k) / 32] >> ((lo + k) % 32)) & 1u) << k;
  return out;
}

void put_bits(svBitVecVal* v, int lo, int width, uint32_t value) {
  for (int k = 0; k < width; ++k) {
    uint32_t bit = (value >> k) & 1u;
    v[(lo + k) / 32] = (v[(lo + k) / 32] & ~(1u << ((lo + k) % 32))) | (bit << ((lo + k) % 32));
  }
}

// nbr_cabac_t of a model record, 134 bits with abs_mvd at the bottom
constexpr int kMvdBits = 7;
constexpr int kMvdMax = (1 << kMvdBits) - 1;
constexpr int kMvdEnd = 16 * kMvdBits;
constexpr int kRefGt1 = kMvdEnd;
constexpr int kRefGt0 = kRefGt1 + 4;
constexpr int kFlags = kRefGt0 + 4;
constexpr int kNbrBits = kFlags + 14;
void clip_nbr_bits(const hv::MbRecord& m, svBitVecVal* v) {
  for (int k = 0; k < (kNbrBits + 31) / 32; ++k) v[k] = 0;
  bool pcm = m.kind == hv::MB_IPCM;
  bool intra = m.kind == hv::MB_I4X4 || m.kind == hv::MB_I8X8 || m.kind == hv::MB_I16X16;
  bool skip = m.kind == hv::MB_P_SKIP || m.kind == hv::MB_B_SKIP;
  bool coded = !pcm && !skip;
  for (int l = 0; l < 2; ++l)
    for (int x = 0; x < 4; ++x)
      for (int c = 0; c < 2; ++c) {
        int a = clip_inter(m) ? std::abs(m.mvd[l][blk_at(x, 3)][c]) : 0;
        put_bits(v, 8 * kMvdBits * l + 2 * kMvdBits * x + kMvdBits * c, kMvdBits, a > kMvdMax ? kMvdMax : a);
      }
  for (int l = 0; l < 2; ++l)
    for (int x = 0; x < 2; ++x) {
      bool ref = clip_inter(m) && !clip_direct(m, 2 + x);
      put_bits(v, kRefGt0 + 2 * l + x, 1, ref && m.ref_idx[l][2 + x] > 0);
      put_bits(v, kRefGt1 + 2 * l + x, 1, ref && m.ref_idx[l][2 + x] > 1);
    }
  for (int x = 0; x < 2; ++x) {
    put_bits(v, kFlags + x, 1, pcm || (coded && m.cbp / 16 == 2 && m.total_cac[1][2 + x] > 0));
    put_bits(v, kFlags + 2 + x, 1, pcm || (coded && m.cbp / 16 == 2 && m.total_cac[0][2 + x] > 0));
  }
  for (int x = 0; x < 4; ++x) {
    int b = blk_at(x, 3);
    bool set = (m.cbp >> (b / 4)) & 1;
    if (!m.transform_8x8) set = set && m.total_luma[b] > 0;
    put_bits(v, kFlags + 4 + x, 1, pcm || (coded && set));
  }
  for (int c = 0; c < 2; ++c) put_bits(v, kFlags + 8 + c, 1, pcm || (coded && m.cbp / 16 != 0 && m.total_cdc[c] > 0));
  put_bits(v, kFlags + 10, 1, pcm || (m.kind == hv::MB_I16X16 && m.total_luma_dc > 0));
  put_bits(v, kFlags + 11, 1, intra && m.chroma_mode != 0);
  put_bits(v, kFlags + 12, 1, m.kind == hv::MB_B_SKIP || (m.kind == hv::MB_B && m.mb_type == 0));
  put_bits(v, kFlags + 13, 1, skip);
}

// picture and slice types of the clip, for the cycle figures
int clip_pictures_of(int type) {
  int n = 0;
  for (const ClipPicture& p : clip_pictures) {
    bool has = false;
    for (const auto& sl : p.job.slices) has = has || sl.slice_type == type;
    n += has;
  }
  return n;
}

// I pictures for the neighbour rules of MBAFF pairs. They are written here and decoded by the
// model, whose bins and records the decoder is checked against like those of a clip.
struct GenPicture {
  bool mbaff = false;
  int width = 3, height = 4, qp = 26;
  std::vector<Mb> mbs;
};

// macroblock holding (xN, yN) left of or above macroblock cur, clause 6.4.12 and table 6-4, or -1
int gen_locate(const GenPicture& p, int cur, int xN, int yN, int max, int& xW, int& yW) {
  xW = (xN + max) % max;
  yW = (yN + max) % max;
  if (!p.mbaff) {
    int x = cur % p.width, y = cur / p.width;
    if (xN < 0) return x > 0 ? cur - 1 : -1;
    return y > 0 ? cur - p.width : -1;
  }
  int pair = cur / 2, px = pair % p.width, py = pair / p.width;
  bool top = cur % 2 == 0, field = p.mbs[cur].field;
  if (xN < 0) {
    if (px == 0) return -1;
    int a = cur - cur % 2 - 2;
    bool a_field = p.mbs[a].field;
    if (!field) {
      yW = a_field ? (yN + (top ? 0 : max)) >> 1 : yN;
      return a_field ? a + (yN & 1) : a + !top;
    }
    if (a_field) return a + !top;
    int row = 2 * yN + !top;
    yW = row % max;
    return a + (row >= max);
  }
  if (!field && !top) return cur - 1;
  if (py == 0) return -1;
  int b = 2 * (pair - p.width);
  if (field && top && p.mbs[b].field) return b;
  return b + 1;
}

int gen_blk_level() {
  int v = 1 + (int)rnd(3);
  return rnd(2) ? -v : v;
}

cabac_tb::Block gen_block(int cat, bool field_mb, bool filled) {
  static const int kMax[5] = {16, 15, 16, 4, 15};
  cabac_tb::Block b;
  b.cat = cat;
  b.field = field_mb;
  b.max_coeff = kMax[cat];
  b.coef.assign(b.max_coeff, 0);
  if (filled)
    for (int i = 0, n = 1 + (int)rnd(3); i < n; ++i) b.coef[rnd(b.max_coeff)] = gen_blk_level();
  return b;
}

// Every luma prediction is DC, so that no mode needs samples that are not available.
void gen_mb(Mb& m, int kind, int cbp_luma, int cbp_chroma, int qp_delta) {
  m = Mb();
  m.kind = kind;
  m.i16 = 2;
  for (int k = 0; k < 16 && kind == kI4x4; ++k) m.prev[k] = 1;
  m.cbp_luma = kind == kIpcm ? 0 : cbp_luma;
  m.cbp_chroma = kind == kIpcm ? 0 : cbp_chroma;
  m.qp_delta = qp_delta;
  for (int k = 0; k < 384; ++k) m.pcm[k] = rnd(256);
}

void gen_write_mb(hv::CabacEncoder& enc, GenPicture& p, int cur, int& qp, int prev) {
  Mb& m = p.mbs[cur];
  bool field_mb = p.mbaff && m.field;
  int xW, yW;
  auto at = [&](int xN, int yN, int max) { return gen_locate(p, cur, xN, yN, max, xW, yW); };

  // mb_field_decoding_flag of the pair
  if (p.mbaff && cur % 2 == 0) {
    int pair = cur / 2, inc = 0;
    if (pair % p.width > 0) inc += p.mbs[cur - 2].field;
    if (pair / p.width > 0) inc += p.mbs[2 * (pair - p.width)].field;
    enc.decision(ctx[70 + inc], m.field);
  }

  // mb_type
  int left = at(-1, 0, 16), above = at(0, -1, 16);
  auto not_nxn = [&](int n) { return n >= 0 && p.mbs[n].kind != kI4x4; };
  enc.decision(ctx[3 + not_nxn(left) + not_nxn(above)], m.kind != kI4x4);
  if (m.kind == kIpcm) {
    enc.terminate(1);
    while (!enc.byte_aligned()) enc.put_bits(0, 1);
    for (int k = 0; k < 384; ++k) enc.put_bits(m.pcm[k], 8);
    enc.start();
    m.qp = qp;
    m.qp_delta = 0;
    return;
  }
  if (m.kind == kI16x16) {
    enc.terminate(0);
    enc.decision(ctx[6], m.cbp_luma != 0);
    enc.decision(ctx[7], m.cbp_chroma != 0);
    if (m.cbp_chroma) enc.decision(ctx[8], m.cbp_chroma == 2);
    enc.decision(ctx[9], m.i16 >> 1);
    enc.decision(ctx[10], m.i16 & 1);
  } else {
    for (int k = 0; k < 16; ++k) {
      enc.decision(ctx[68], m.prev[k]);
      if (!m.prev[k])
        for (int b = 0; b < 3; ++b) enc.decision(ctx[69], (m.rem[k] >> b) & 1);
    }
  }

  // intra_chroma_pred_mode, horizontal or vertical only with the samples they need
  if (m.kind != kIpcm) {
    uint32_t r = rnd(3);
    m.chroma = (r == 1 && left >= 0) || (r == 2 && above >= 0) ? (int)r : 0;
  }
  auto chroma_nz = [&](int n) { return n >= 0 && p.mbs[n].kind != kIpcm && p.mbs[n].chroma != 0; };
  for (int b = 0; b < 3; ++b) {
    int bit = m.chroma > b;
    enc.decision(ctx[b == 0 ? 64 + chroma_nz(left) + chroma_nz(above) : 67], bit);
    if (!bit) break;
  }

  // coded_block_pattern, the luma bins by the 8x8 block holding each neighbouring row
  if (m.kind == kI4x4) {
    auto luma_zero = [&](int n, int xw, int yw) {
      return n >= 0 && p.mbs[n].kind != kIpcm && !((p.mbs[n].cbp_luma >> (2 * (yw / 8) + xw / 8)) & 1);
    };
    for (int b8 = 0; b8 < 4; ++b8) {
      int x = (b8 % 2) * 8, y = (b8 / 2) * 8, a, b;
      if (b8 & 1) {
        a = !((m.cbp_luma >> (b8 - 1)) & 1);
      } else {
        int n = at(-1, y, 16);
        a = luma_zero(n, xW, yW);
      }
      if (b8 & 2) {
        b = !((m.cbp_luma >> (b8 - 2)) & 1);
      } else {
        int n = at(x, -1, 16);
        b = luma_zero(n, xW, yW);
      }
      enc.decision(ctx[73 + a + 2 * b], (m.cbp_luma >> b8) & 1);
    }
    auto coded = [&](int n, int two) {
      return n >= 0 && (p.mbs[n].kind == kIpcm || (two ? p.mbs[n].cbp_chroma == 2 : p.mbs[n].cbp_chroma != 0));
    };
    enc.decision(ctx[77 + coded(left, 0) + 2 * coded(above, 0)], m.cbp_chroma != 0);
    if (m.cbp_chroma) enc.decision(ctx[81 + coded(left, 1) + 2 * coded(above, 1)], m.cbp_chroma == 2);
  }

  // mb_qp_delta after the macroblock before this one in decoding order
  if (m.kind == kI16x16 || m.cbp_luma || m.cbp_chroma) {
    const Mb* pm = prev >= 0 ? &p.mbs[prev] : nullptr;
    int prev_nz =
        pm && pm->kind != kIpcm && (pm->kind == kI16x16 || pm->cbp_luma || pm->cbp_chroma) && pm->qp_delta != 0;
    int mapped = m.qp_delta > 0 ? 2 * m.qp_delta - 1 : -2 * m.qp_delta;
    for (int k = 0; k <= mapped; ++k) enc.decision(ctx[k == 0 ? 60 + prev_nz : k == 1 ? 62 : 63], k < mapped);
    qp = (qp + m.qp_delta + 52) % 52;
  } else {
    m.qp_delta = 0;
  }
  m.qp = qp;

  // residual blocks, coded_block_flag of a neighbour from the macroblock holding the row
  auto nbr_flag = [&](int n, int slot) { return n < 0 || p.mbs[n].kind == kIpcm ? 1 : p.mbs[n].cbf[slot]; };
  for (int slot = 0; slot < 27; ++slot) m.cbf[slot] = 0;
  for (int slot = 0; slot < 27; ++slot) {
    int cat, a, b;
    if (slot == 0) {
      if (m.kind != kI16x16) continue;
      cat = 0;
      a = nbr_flag(left, 0);
      b = nbr_flag(above, 0);
    } else if (slot <= 16) {
      if (!((m.cbp_luma >> ((slot - 1) / 4)) & 1)) continue;
      cat = m.kind == kI16x16 ? 1 : 2;
      int blk = slot - 1, x = (blk & 1) | ((blk >> 1) & 2), y = ((blk >> 1) & 1) | ((blk >> 2) & 2);
      if (x > 0) {
        a = m.cbf[1 + blk_at(x - 1, y)];
      } else {
        int n = at(-1, 4 * y, 16);
        a = nbr_flag(n, 1 + blk_at(xW / 4, yW / 4));
      }
      if (y > 0) {
        b = m.cbf[1 + blk_at(x, y - 1)];
      } else {
        int n = at(4 * x, -1, 16);
        b = nbr_flag(n, 1 + blk_at(xW / 4, yW / 4));
      }
    } else if (slot <= 18) {
      if (!m.cbp_chroma) continue;
      cat = 3;
      a = nbr_flag(left, slot);
      b = nbr_flag(above, slot);
    } else {
      if (m.cbp_chroma != 2) continue;
      cat = 4;
      int base = slot >= 23 ? 23 : 19, i = slot - base, x = i & 1, y = i >> 1;
      if (x) {
        a = m.cbf[slot - 1];
      } else {
        int n = at(-1, 4 * y, 8);
        a = nbr_flag(n, base + 2 * (yW / 4) + xW / 4);
      }
      if (y) {
        b = m.cbf[slot - 2];
      } else {
        int n = at(4 * x, -1, 8);
        b = nbr_flag(n, base + 2 * (yW / 4) + xW / 4);
      }
    }
    cabac_tb::Block blk = gen_block(cat, field_mb, rnd(3) != 0);
    blk.cbf_inc = a + 2 * b;
    cabac_tb::encode_block(enc, ctx, blk);
    bool any = false;
    for (int v : blk.coef) any = any || v;
    m.cbf[slot] = any;
  }
}

// one slice over the picture, decoded by the model, false when the model finds an error
bool gen_add_picture(GenPicture& p) {
  int total = p.width * p.height;
  hv::cabac_init_contexts(ctx, hv::SLICE_I, 0, p.qp);
  hv::CabacEncoder enc;
  enc.start();
  int qp = p.qp;
  for (int cur = 0; cur < total; ++cur) {
    gen_write_mb(enc, p, cur, qp, cur - 1);
    if (!p.mbaff || cur % 2) enc.terminate(cur == total - 1);
  }
  enc.finish();
  std::vector<uint8_t> nal = escape(enc.bytes());

  hv::PictureJob job;
  job.structure = p.mbaff ? hv::PIC_MBAFF : hv::PIC_FRAME;
  job.interlaced = true;
  job.cabac = true;
  job.width_mbs = p.width;
  job.height_mbs = p.height;
  job.pic_mbs = total;
  for (auto& list : job.scaling4x4)
    for (uint8_t& v : list) v = 16;
  for (auto& list : job.scaling8x8)
    for (uint8_t& v : list) v = 16;
  hv::JobSlice s;
  s.last = true;
  s.slice_qp = p.qp;
  s.deblock_idc = 1;
  clip.insert(clip.end(), {0x5a, 0x5a});
  s.data_addr = kClipBase + clip.size();
  clip.insert(clip.end(), nal.begin(), nal.end());
  s.end_addr = kClipBase + clip.size();
  clip.insert(clip.end(), 16, 0xc3);
  job.slices.push_back(s);

  hv::SpanMem mem(clip.data(), clip.size(), kClipBase);
  hv::H264Model model;
  ClipPicture pic;
  pic.job = job;
  model.on_mb = [&](const hv::MbRecord& r) { pic.mbs.push_back(r); };
  model.on_cabac_bin = [&](int addr, int ctx_idx, int bin) { pic.bins.push_back({addr, ctx_idx, bin}); };
  hv::PictureResult r = model.decode_picture(job, mem);
  bool ok = !r.parse_error && r.concealed == 0 && (int)pic.mbs.size() == total;
  for (int a = 0; ok && a < total; ++a) {
    const hv::MbRecord& got = pic.mbs[a];
    const Mb& want = p.mbs[a];
    ok = got.kind == want.kind && got.field == (p.mbaff && want.field) && got.qp_y == want.qp;
  }
  if (!ok) {
    printf("the model does not decode written picture %zu as written\n", clip_pictures.size());
    for (const std::string& e : r.errors) printf("  %s\n", e.c_str());
    return false;
  }
  clip_pictures.push_back(pic);
  return true;
}

// pairs of a 3x4 MBAFF picture, kinds of top and bottom, field flag and luma and chroma patterns
struct GenPair {
  int kind[2], field, cbp_luma[2], cbp_chroma[2];
};

GenPicture gen_pairs(const std::vector<GenPair>& pairs) {
  GenPicture p;
  p.mbaff = true;
  p.qp = 10 + rnd(30);
  p.mbs.resize(12);
  for (int pair = 0; pair < 6; ++pair) {
    const GenPair& g = pairs[pair];
    for (int k = 0; k < 2; ++k) {
      gen_mb(p.mbs[2 * pair + k], g.kind[k], g.cbp_luma[k], g.cbp_chroma[k], 0);
      p.mbs[2 * pair + k].field = g.field;
    }
  }
  return p;
}

// every macroblock Intra16x16 without coefficients, mb_qp_delta of delta at macroblock at
GenPicture gen_flat(bool mbaff, int at, int delta) {
  GenPicture p;
  p.mbaff = mbaff;
  p.qp = 10 + rnd(30);
  p.mbs.resize(12);
  for (int k = 0; k < 12; ++k) gen_mb(p.mbs[k], kI16x16, 0, 0, k == at ? delta : 0);
  return p;
}

GenPicture gen_random(bool mbaff) {
  GenPicture p;
  p.mbaff = mbaff;
  p.width = 1 + rnd(5);
  p.height = 2 * (1 + rnd(3));
  p.qp = 10 + rnd(30);
  p.mbs.resize(p.width * p.height);
  for (size_t k = 0; k < p.mbs.size(); ++k) {
    uint32_t r = rnd(100);
    int kind = r < 25 ? kIpcm : r < 60 ? kI16x16 : kI4x4;
    int luma = kind == kI16x16 ? (rnd(2) ? 15 : 0) : rnd(16);
    gen_mb(p.mbs[k], kind, luma, rnd(3), rnd(3) ? 0 : (int)rnd(21) - 10);
    p.mbs[k].field = k % 2 ? p.mbs[k - 1].field : rnd(2);
  }
  return p;
}

bool gen_case(const std::string& name) {
  const int frame = 0, field = 1, pcm = kIpcm, nxn = kI4x4, i16 = kI16x16;
  std::vector<GenPicture> pics;
  if (name == "mbaff_qp_delta") {
    // a nonzero delta on a top, a bottom and a last macroblock, each read by the next
    pics.push_back(gen_flat(true, 0, 5));
    pics.push_back(gen_flat(true, 3, -4));
    pics.push_back(gen_flat(true, 6, 2));
  } else if (name == "mbaff_qp_delta_after_frame") {
    pics.push_back(gen_flat(false, 11, 1 + rnd(5)));
    pics.push_back(gen_flat(true, -1, 0));
  } else if (name == "mbaff_cbp_pcm") {
    // a field pair beside frame pairs of I_PCM and Intra4x4 in both orders, and a frame pair after it
    pics.push_back(gen_pairs({{{nxn, pcm}, frame, {0, 0}, {0, 0}},
                              {{nxn, nxn}, field, {0, 0}, {0, 0}},
                              {{nxn, nxn}, frame, {0, 0}, {0, 0}},
                              {{pcm, nxn}, frame, {0, 0}, {0, 0}},
                              {{nxn, nxn}, field, {0, 0}, {0, 0}},
                              {{nxn, nxn}, frame, {0, 0}, {0, 0}}}));
    pics.push_back(gen_pairs({{{nxn, pcm}, frame, {15, 0}, {2, 0}},
                              {{nxn, nxn}, field, {5, 10}, {1, 2}},
                              {{pcm, nxn}, frame, {0, 15}, {0, 2}},
                              {{pcm, nxn}, frame, {0, 0}, {0, 0}},
                              {{nxn, nxn}, field, {0, 0}, {0, 0}},
                              {{nxn, nxn}, frame, {0, 0}, {0, 0}}}));
  } else if (name == "mbaff_cbf_pcm") {
    // a field pair with AC blocks beside frame pairs of I_PCM and Intra16x16 without AC blocks
    pics.push_back(gen_pairs({{{pcm, i16}, frame, {0, 0}, {0, 0}},
                              {{i16, i16}, field, {15, 15}, {2, 2}},
                              {{i16, i16}, frame, {15, 15}, {2, 2}},
                              {{i16, pcm}, frame, {0, 0}, {0, 0}},
                              {{i16, i16}, field, {15, 15}, {2, 2}},
                              {{pcm, i16}, frame, {0, 15}, {0, 2}}}));
    pics.push_back(gen_pairs({{{pcm, nxn}, frame, {0, 0}, {0, 0}},
                              {{nxn, nxn}, field, {15, 15}, {2, 2}},
                              {{nxn, pcm}, frame, {15, 0}, {2, 0}},
                              {{nxn, pcm}, frame, {0, 0}, {0, 0}},
                              {{nxn, nxn}, field, {15, 15}, {2, 2}},
                              {{i16, i16}, frame, {0, 0}, {0, 0}}}));
  } else if (name == "mbaff_random") {
    for (int k = 0; k < 12; ++k) pics.push_back(gen_random(k % 4 != 3));
  } else {
    printf("no written case %s\n", name.c_str());
    return false;
  }
  for (GenPicture& p : pics)
    if (!gen_add_picture(p)) return false;
  return true;
}

}  // namespace

extern "C" {

void tb_seed(int seed) { rng.seed((uint64_t)seed * 0x2545f4914f6cdd1dull + 3); }

int tb_rand(int n) { return (int)rnd((uint32_t)n); }

int tb_mem(long long addr) {
  uint64_t a = (uint64_t)addr;
  if (clip_mode) return a >= kClipBase && a < kClipBase + clip.size() ? clip[a - kClipBase] : 0;
  if (a < kMemBase || a >= kMemBase + mem.size()) return 0;
  return mem[a - kMemBase];
}

// damage 0 writes a correct picture, 1 an mb_qp_delta of +26, 2 random byte errors and 3 a slice
// cut short. A damaged picture is one slice, and checking stops at the damage.
int damage = 0;
bool checking = true;

void tb_new_picture(int damage_kind, int* w, int* h, int* mono_out, int* t8_out, int* field_out,
                    int* slice_count, int* expect_error) {
  damage = damage_kind;
  checking = damage != 2;
  checking_mb = -1;
  width = 1 + rnd(5);
  height = 1 + rnd(3);
  mono = rnd(5) == 0;
  t8_mode = rnd(2);
  field = rnd(4) == 0;
  int total = width * height;
  mbs.assign(total, Mb());
  slices.clear();
  for (int first = 0; first < total;) {
    Slice s;
    s.first = first;
    s.count = (rnd(3) == 0 && !damage) ? 1 + rnd(total - first) : total - first;
    s.qp = rnd(52);
    first += s.count;
    slices.push_back(s);
  }
  mem.assign(64, 0x5a);
  for (size_t si = 0; si < slices.size(); ++si) {
    Slice& s = slices[si];
    hv::cabac_init_contexts(ctx, 2, 0, s.qp);
    hv::CabacEncoder enc;
    enc.start();
    int qp = s.qp;
    for (int k = 0; k < s.count; ++k) {
      int addr = s.first + k;
      random_mb(mbs[addr]);
      mbs[addr].slice = (int)si;
    }
    if (damage == 1) {
      // a random macroblock becomes Intra16x16 with the out-of-range delta
      Mb& m = mbs[s.first + rnd(s.count)];
      m.kind = kI16x16;
      m.t8 = 0;
      m.chroma = mono ? 0 : m.chroma;
      m.cbp_luma = rnd(2) ? 15 : 0;
      m.cbp_chroma = mono ? 0 : rnd(3);
      m.qp_delta = 26;
      for (int k = 0; k < 16; ++k) m.prev[k] = m.rem[k] = 0;
      for (int slot = 0; slot < 27; ++slot) {
        int cat = slot == 0 ? 0 : slot <= 16 ? 1 : slot <= 18 ? 3 : 4;
        m.blk[slot] = make_block(cat);
      }
    }
    for (int k = 0; k < s.count; ++k) {
      int addr = s.first + k;
      encode_mb(enc, addr, qp, k ? &mbs[addr - 1] : nullptr);
      mbs[addr].end_of_slice = k == s.count - 1;
      enc.terminate(mbs[addr].end_of_slice);
    }
    enc.finish();
    std::vector<uint8_t> rbsp = enc.bytes();
    int zero_words = rnd(3) == 0 ? 1 + rnd(8) : 0;
    for (int k = 0; k < zero_words; ++k) {
      rbsp.push_back(0);
      rbsp.push_back(0);
    }
    if (damage == 2)
      for (int k = 0, n = 1 + rnd(4); k < n; ++k) rbsp[rnd((uint32_t)rbsp.size())] ^= 1 << rnd(8);
    if (damage == 3) rbsp.resize(rbsp.size() / 2);
    std::vector<uint8_t> nal = escape(rbsp);
    if (zero_words && damage != 3) nal.push_back(3);
    s.addr = kMemBase + mem.size();
    mem.insert(mem.end(), nal.begin(), nal.end());
    s.end = kMemBase + mem.size();
    mem.resize(mem.size() + 16 + rnd(32), 0xc3);
  }
  mem.resize(mem.size() + 256, 0);
  *w = width;
  *h = height;
  *mono_out = mono;
  *t8_out = t8_mode;
  *field_out = field;
  *slice_count = (int)slices.size();
  *expect_error = damage == 1 || damage == 3 ? 1 : damage == 2 ? 2 : 0;
}

// reads a clip and keeps its CABAC frame and field pictures, or with mbaff set its MBAFF frames, returns how many
int tb_open_clip(const char* path, int mbaff) {
  clip_mbaff = mbaff != 0;
  FILE* f = fopen(path, "rb");
  if (!f) return 0;
  uint8_t buf[65536];
  size_t n;
  while ((n = fread(buf, 1, sizeof buf, f)) > 0) clip.insert(clip.end(), buf, buf + n);
  fclose(f);
  clip_mode = true;
  hv::SpanMem mem(clip.data(), clip.size(), kClipBase);
  hv::H264Driver drv;
  hv::H264Model model;
  model.options.inter_slices = true;
  ClipPicture pic;
  model.on_mb = [&](const hv::MbRecord& m) { pic.mbs.push_back(m); };
  model.on_cabac_bin = [&](int addr, int ctx_idx, int bin) { pic.bins.push_back({addr, ctx_idx, bin}); };
  auto drain = [&]() {
    while (!drv.events.empty()) {
      hv::DriverEvent ev = drv.events.front();
      drv.events.pop_front();
      if (ev.kind != hv::DriverEvent::DECODE) continue;
      pic = ClipPicture();
      pic.job = ev.job;
      hv::PictureResult r = model.decode_picture(ev.job, mem);
      if (ev.job.cabac && (ev.job.structure == hv::PIC_MBAFF) == clip_mbaff && ev.job.chroma <= 1 && !r.parse_error &&
          r.concealed == 0 && !r.unsupported)
        clip_pictures.push_back(pic);
    }
  };
  for (const hv::NalUnit& nal : hv::split_annexb(clip.data(), clip.size(), kClipBase)) {
    drv.push_nal(mem, nal);
    drain();
  }
  drv.flush();
  drain();
  return (int)clip_pictures.size();
}

// written pictures of a named case instead of a clip, returns how many
int tb_open_case(const char* name, int seed) {
  rng.seed((uint64_t)seed * 0x9e3779b97f4a7c15ull + 11);
  clip_mode = true;
  clip_mbaff = true;
  return gen_case(name) ? (int)clip_pictures.size() : 0;
}

void tb_clip_picture(int* w, int* h, int* mono_out, int* t8_out, int* field_out, int* slice_count,
                     int* direct_8x8, int* mbaff) {
  clip_pic = &clip_pictures[clip_next++];
  clip_bin_pos = 0;
  const hv::PictureJob& j = clip_pic->job;
  width = j.width_mbs;
  height = j.field() ? j.height_mbs / 2 : j.height_mbs;
  mono = j.chroma == 0;
  field = j.field();
  checking = true;
  checking_mb = -1;
  *w = width;
  *h = height;
  *mono_out = mono;
  *t8_out = j.transform_8x8_mode;
  *field_out = field;
  *slice_count = (int)j.slices.size();
  *direct_8x8 = j.direct_8x8_inference;
  *mbaff = j.structure == hv::PIC_MBAFF;
}

void tb_clip_slice(int k, int* first, int* count, int* qp, long long* addr, int* bit, long long* end, int* type,
                   int* idc, int* ref_l0, int* ref_l1) {
  const std::vector<hv::JobSlice>& sl = clip_pic->job.slices;
  *type = sl[k].slice_type;
  *idc = sl[k].cabac_init_idc;
  *ref_l0 = sl[k].num_ref_l0_minus1;
  *ref_l1 = sl[k].slice_type == hv::SLICE_B ? sl[k].num_ref_l1_minus1 : 0;

  *first = sl[k].first_mb;
  *count = (k + 1 < (int)sl.size() ? sl[k + 1].first_mb : clip_pic->job.pic_mbs) - sl[k].first_mb;
  *qp = sl[k].slice_qp;
  *addr = (long long)sl[k].data_addr;
  *bit = sl[k].data_bit;
  *end = (long long)sl[k].end_addr;
}

// every bin against the model's, ctxIdx -1 for bypass and 276 for terminate
int tb_clip_bin(int ctx_idx, int bin) {
  if (!clip_mode || !clip_pic) return 0;
  int bad = 0;
  if (clip_bin_pos >= clip_pic->bins.size()) {
    bad = 1;
  } else {
    const ClipBin& want = clip_pic->bins[clip_bin_pos];
    bad = want.ctx != ctx_idx || want.bin != bin;
    if (bad && ++mismatches < 10)
      printf("clip bin %zu of macroblock %d: ctxIdx %d bin %d, model ctxIdx %d bin %d\n", clip_bin_pos, want.addr,
             ctx_idx, bin, want.ctx, want.bin);
  }
  ++clip_bin_pos;
  return bad;
}

// blocks against the model's levels, a block the model lists but the decoder leaves out must be zero
int clip_block(int addr, int blk, const svBitVecVal* coef) {
  const hv::MbRecord& m = clip_pic->mbs[addr];
  int bad = 0;
  for (int p = 0; p < 16; ++p) {
    int16_t got = (int16_t)((coef[p / 2] >> (16 * (p % 2))) & 0xffff);
    int16_t want = (m.coef_sent >> blk) & 1 ? m.coef[blk][p] : 0;
    if (got != want) bad = 1;
  }
  clip_seen[blk] = (uint32_t)addr + 1;
  ++blocks_checked;
  if (bad && ++mismatches < 10) {
    printf("clip macroblock %d kind %d: block %d differs from the model\n  model:", addr, m.kind, blk);
    for (int p = 0; p < 16; ++p) printf(" %d", (m.coef_sent >> blk) & 1 ? m.coef[blk][p] : 0);
    printf("\n  got:  ");
    for (int p = 0; p < 16; ++p) printf(" %d", (int16_t)((coef[p / 2] >> (16 * (p % 2))) & 0xffff));
    printf("\n");
  }
  return bad;
}

int clip_record(int addr, int kind, int t8, int i16, int chroma, int cbp, int qp, int end_of_slice) {
  const hv::MbRecord& m = clip_pic->mbs[addr];
  int bad = 0;
  for (int blk = 0; blk < 27; ++blk) {
    if (clip_seen[blk] == (uint32_t)addr + 1 || !((m.coef_sent >> blk) & 1)) continue;
    for (int p = 0; p < 16; ++p)
      if (m.coef[blk][p]) bad = 1;
  }
  if (kind != m.kind || t8 != (int)m.transform_8x8 || (m.kind == hv::MB_I16X16 && i16 != m.i16_mode) ||
      (m.kind != hv::MB_IPCM && (chroma != m.chroma_mode || cbp != m.cbp)) || qp != m.qp_y ||
      end_of_slice != (int)m.last_in_slice)
    bad = 1;
  ++records_checked;
  ++clip_mbs_checked;
  if (bad && ++mismatches < 10)
    printf("clip macroblock %d: kind %d/%d t8 %d/%d i16 %d/%d chroma %d/%d cbp %d/%d qp %d/%d end %d/%d\n", addr,
           kind, m.kind, t8, (int)m.transform_8x8, i16, m.i16_mode, chroma, m.chroma_mode, cbp, m.cbp, qp, m.qp_y,
           end_of_slice, (int)m.last_in_slice);
  return bad;
}

void tb_slice(int k, int* first, int* count, int* qp, long long* addr, long long* end) {
  *first = slices[k].first;
  *count = slices[k].count;
  *qp = slices[k].qp;
  *addr = (long long)slices[k].addr;
  *end = (long long)slices[k].end;
}

int tb_got_block(int addr, int blk, const svBitVecVal* coef) {
  if (!checking) return 0;
  if (clip_mode) return clip_block(addr, blk, coef);
  if (addr != checking_mb) {
    checking_mb = addr;
    build_expected(mbs[addr]);
  }
  ++blocks_checked;
  int bad = 0;
  if (expect_pos >= expect_blocks.size()) {
    bad = 1;
  } else {
    const auto& e = expect_blocks[expect_pos++];
    if (e.first != blk) bad = 1;
    for (int p = 0; p < 16; ++p) {
      int16_t got = (int16_t)((coef[p / 2] >> (16 * (p % 2))) & 0xffff);
      if (got != e.second[p]) bad = 1;
    }
  }
  if (bad && ++mismatches < 10) {
    printf("macroblock %d kind %d: block %d not as expected", addr, mbs[addr].kind, blk);
    if (expect_pos <= expect_blocks.size() && expect_pos > 0) {
      const auto& e = expect_blocks[expect_pos - 1];
      printf(", expected block %d:", e.first);
      for (int p = 0; p < 16; ++p) printf(" %d", e.second[p]);
    }
    printf("\n  got:");
    for (int p = 0; p < 16; ++p) printf(" %d", (int16_t)((coef[p / 2] >> (16 * (p % 2))) & 0xffff));
    printf("\n");
  }
  return bad;
}


// upper-row record of a macroblock from the model, as the parse stage would write it
void tb_clip_nbr(int addr, svBitVecVal* nbr, int* kind, int* t8, int* cbp, int* chroma) {
  const hv::MbRecord& m = clip_pic->mbs[addr];
  clip_nbr_bits(m, nbr);
  *kind = m.kind;
  *t8 = m.transform_8x8;
  *cbp = m.kind == hv::MB_IPCM ? 0 : m.cbp;
  *chroma = m.chroma_mode;
}

// mb_inter_syn_t and nbr_cabac_t of a record against the model
int tb_clip_inter(int addr, const svBitVecVal* inter, const svBitVecVal* nbr) {
  const hv::MbRecord& m = clip_pic->mbs[addr];
  bool b_slice = m.kind == hv::MB_B || m.kind == hv::MB_B_SKIP;
  int partition = 0, sub[4] = {0, 0, 0, 0}, lists[4] = {0, 0, 0, 0};
  bool eight = (m.kind == hv::MB_P && m.mb_type == 3) || (m.kind == hv::MB_B && m.mb_type == 22);
  if (m.kind == hv::MB_P_SKIP || m.kind == hv::MB_B_SKIP || (m.kind == hv::MB_B && m.mb_type == 0)) {
    partition = 3;
  } else if (eight) {
    partition = 3;
    for (int k = 0; k < 4; ++k) {
      sub[k] = m.sub_mb_type[k];
      static const int kBSubLists[13] = {0, 1, 2, 3, 1, 1, 2, 2, 3, 3, 1, 2, 3};
      lists[k] = b_slice ? kBSubLists[sub[k]] : 1;
    }
  } else if (m.kind == hv::MB_P) {
    partition = m.mb_type;
    for (int k = 0; k < 4; ++k) lists[k] = 1;
  } else if (m.kind == hv::MB_B) {
    partition = m.partition;
    const int* pl = kBTypeLists[m.mb_type];
    sub[0] = pl[0];
    sub[1] = pl[1];
    for (int k = 0; k < 4; ++k) {
      int part = partition == 0 ? 0 : partition == 1 ? k / 2 : k % 2;
      lists[k] = pl[part];
    }
  }
  int bad = 0;
  if ((int)bits_at(inter, 1080, 2) != partition) bad = 1;
  for (int k = 0; k < 4; ++k)
    if ((int)bits_at(inter, 1064 + 4 * k, 4) != sub[k]) bad = 1;
  for (int l = 0; l < 2; ++l)
    for (int k = 0; k < 4; ++k) {
      int got = (int)bits_at(inter, (l ? 1024 : 1044) + 5 * k, 5);
      int want = (lists[k] >> l) & 1 ? m.ref_idx[l][k] : 0;
      if (got != want) bad = 1;
    }
  for (int l = 0; l < 2; ++l)
    for (int b = 0; b < 16; ++b)
      for (int c = 0; c < 2; ++c) {
        int got = (int16_t)bits_at(inter, (l ? 0 : 512) + 32 * b + 16 * c, 16);
        int want = clip_inter(m) ? m.mvd[l][b][c] : 0;
        if (got != want) bad = 1;
      }
  svBitVecVal want_nbr[(kNbrBits + 31) / 32];
  clip_nbr_bits(m, want_nbr);
  for (int k = 0; k < 16; ++k) clip_wide_mvd += bits_at(want_nbr, kMvdBits * k, kMvdBits) > 63;
  for (int k = 0; k < kNbrBits; ++k)
    if (bits_at(nbr, k, 1) != bits_at(want_nbr, k, 1)) bad = 1;
  if (bad && ++mismatches < 10) {
    printf("clip macroblock %d kind %d mb_type %d: inter syntax or neighbour fields differ from the model\n", addr,
           m.kind, m.mb_type);
    printf("  partition %d/%d sub %x/%x%x%x%x\n", (int)bits_at(inter, 1080, 2), partition,
           (unsigned)bits_at(inter, 1064, 16), sub[3], sub[2], sub[1], sub[0]);
    for (int l = 0; l < 2; ++l) {
      printf("  list %d ref", l);
      for (int k = 0; k < 4; ++k)
        printf(" %d/%d", (int)bits_at(inter, (l ? 1024 : 1044) + 5 * k, 5), (lists[k] >> l) & 1 ? m.ref_idx[l][k] : 0);
      printf(" mvd");
      for (int b = 0; b < 16; ++b)
        printf(" %d,%d/%d,%d", (int16_t)bits_at(inter, (l ? 0 : 512) + 32 * b, 16),
               (int16_t)bits_at(inter, (l ? 0 : 512) + 32 * b + 16, 16), m.mvd[l][b][0], m.mvd[l][b][1]);
      printf("\n");
    }
    printf("  nbr %x%08x%08x%08x%08x / %x%08x%08x%08x%08x\n", nbr[4], nbr[3], nbr[2], nbr[1], nbr[0], want_nbr[4],
           want_nbr[3], want_nbr[2], want_nbr[1], want_nbr[0]);
  }
  return bad;
}

// pictures with P and with B slices
void tb_clip_counts(int* p_pictures, int* b_pictures) {
  *p_pictures = clip_pictures_of(hv::SLICE_P);
  *b_pictures = clip_pictures_of(hv::SLICE_B);
}

int tb_check_record(int addr, int kind, int t8, int i16, int prev, const svBitVecVal* rem, int chroma, int cbp,
                    int qp, int sent, int end_of_slice) {
  if (clip_mode) return clip_record(addr, kind, t8, i16, chroma, cbp, qp, end_of_slice);
  if (!checking || addr >= (int)mbs.size()) return checking ? 1 : 0;
  const Mb& m = mbs[addr];
  if (addr != checking_mb) {
    checking_mb = addr;
    build_expected(m);
  }
  int want_prev = 0, bad = 0;
  for (int k = 0; k < 16; ++k) {
    want_prev |= m.prev[k] << k;
    int got_rem = (int)((((uint64_t)rem[1] << 32) | rem[0]) >> (3 * k)) & 7;
    if (got_rem != m.rem[k]) bad = 1;
  }
  int want_cbp = m.kind == kIpcm ? 0 : (m.cbp_chroma << 4) | m.cbp_luma;
  if (kind != m.kind || t8 != m.t8 || (m.kind == kI16x16 && i16 != m.i16) || prev != want_prev ||
      chroma != m.chroma || cbp != want_cbp || qp != m.qp || sent != expected_sent(m) ||
      end_of_slice != (int)m.end_of_slice || expect_pos != expect_blocks.size())
    bad = 1;
  ++records_checked;
  if (bad && ++mismatches < 10) {
    printf("macroblock %d: kind %d/%d t8 %d/%d i16 %d/%d prev %x/%x chroma %d/%d cbp %d/%d qp %d/%d sent %x/%x "
           "end %d/%d blocks %zu/%zu\n",
           addr, kind, m.kind, t8, m.t8, i16, m.i16, prev, want_prev, chroma, m.chroma, cbp, want_cbp, qp, m.qp,
           sent, expected_sent(m), end_of_slice, (int)m.end_of_slice, expect_pos, expect_blocks.size());
  }
  checking_mb = -1;
  return bad;
}

int tb_summary() {
  printf("%llu macroblocks and %llu blocks checked, %d mismatches\n", (unsigned long long)records_checked,
         (unsigned long long)blocks_checked, mismatches);
  if (clip_mode) {
    int fields = 0;
    for (const ClipPicture& p : clip_pictures) fields += p.job.field();
    printf("clip: %zu CABAC pictures (%d fields), %llu macroblocks compared with the model, %llu neighbour mvd "
           "values above 63\n",
           clip_pictures.size(), fields, (unsigned long long)clip_mbs_checked, (unsigned long long)clip_wide_mvd);
  }
  return records_checked > 0 && mismatches == 0;
}
}
