#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "hv_bitreader.h"
#include "hv_cabac.h"
#include "hv_job.h"
#include "hv_tables.h"

namespace {

struct Options {
  uint64_t seed = 1;
  std::string out;
  int width = 64;
  int height = 64;
  int frames = 2;
  bool mono = false;
  bool cip = false;
  bool t8x8_pps = false;
  bool nonref = false;
  int pcm_pct = 10;
  int i16_pct = 40;
  std::string slices = "one";
  int deblock = -1;
  int qp_min = 20;
  int qp_max = 36;
  int crop_right = 0;
  int crop_bottom = 0;
  int corrupt = 0;
  int truncate = 0;
  int backward = 0;
  int drop = 0;
  bool inter = false;
  int refs = 3;
  std::string weights = "none";
  std::string direct = "random";
  bool no_inference = false;
  bool long_term = false;
  bool far = false;
  int skip_pct = 25;
  bool mvd_overflow = false;
  bool invalid_ref = false;
  bool huge_levels = false;
  bool cabac = false;
  int zero_words = 0;
  bool field = false;
  bool p_slices = false;
  bool b_slices = false;
  bool mixed_slices = false;
};

[[noreturn]] void usage(const char* why) {
  fprintf(stderr,
          "error: %s\n"
          "usage: hv_streamgen --out FILE [--seed N] [--size WxH] [--frames N] [--mono] [--cip] [--t8x8]\n"
          "                    [--nonref] [--pcm-pct P] [--i16-pct P] [--slices one|rows|mb1|random|N]\n"
          "                    [--deblock 0|1|2] [--qp MIN:MAX] [--crop R:B] [--corrupt K] [--truncate K]\n"
          "                    [--backward K] [--drop K] [--inter] [--refs N] [--weights none|explicit|extreme|implicit]\n"
          "                    [--direct spatial|temporal|random] [--no-inference] [--long-term] [--far]\n"
          "                    [--skip-pct P] [--cabac] [--zero-words N] [--field] [--p-slices] [--b-slices]\n"
          "                    [--mvd-overflow] [--invalid-ref] [--huge-levels] [--mixed-slices]\n",
          why);
  exit(2);
}

class BitWriter {
 public:
  void u(int bits, uint32_t v) {
    for (int i = bits - 1; i >= 0; --i) bit((v >> i) & 1);
  }
  void bit(int b) {
    cur_ = static_cast<uint8_t>((cur_ << 1) | (b & 1));
    if (++n_ == 8) {
      bytes_.push_back(cur_);
      cur_ = 0;
      n_ = 0;
    }
  }
  void ue(uint32_t v) {
    uint64_t x = static_cast<uint64_t>(v) + 1;
    int len = 0;
    while ((x >> len) > 1) ++len;
    u(len, 0);
    for (int i = len; i >= 0; --i) bit(static_cast<int>((x >> i) & 1));
  }
  void se(int v) { ue(v <= 0 ? static_cast<uint32_t>(-2 * v) : static_cast<uint32_t>(2 * v - 1)); }
  bool aligned() const { return n_ == 0; }
  void trailing() {
    bit(1);
    while (n_) bit(0);
  }
  const std::vector<uint8_t>& bytes() const { return bytes_; }

 private:
  std::vector<uint8_t> bytes_;
  uint8_t cur_ = 0;
  int n_ = 0;
};

// variable-length codes recovered by decoding every bit pattern with the table decoders
struct Code {
  uint32_t bits = 0;
  int len = 0;
};

class VlcTables {
 public:
  VlcTables() {
    const int nc_class[5] = {0, 2, 4, 8, -1};
    for (int c = 0; c < 5; ++c)
      enumerate(16, [&](hv::BitReader& br, uint32_t v, int& len) {
        int t1 = 0, tc = 0;
        if (!hv::read_coeff_token(br, nc_class[c], t1, tc)) return;
        len = static_cast<int>(br.bits_consumed());
        store(coeff_token_[c], std::make_pair(t1, tc), v, len, 16);
      });
    for (int tc = 1; tc <= 15; ++tc)
      enumerate(9, [&](hv::BitReader& br, uint32_t v, int& len) {
        int tz = 0;
        if (!hv::read_total_zeros(br, 16, tc, tz)) return;
        len = static_cast<int>(br.bits_consumed());
        store(total_zeros_[tc], tz, v, len, 9);
      });
    for (int tc = 1; tc <= 3; ++tc)
      enumerate(3, [&](hv::BitReader& br, uint32_t v, int& len) {
        int tz = 0;
        if (!hv::read_total_zeros(br, 4, tc, tz)) return;
        len = static_cast<int>(br.bits_consumed());
        store(total_zeros_dc_[tc], tz, v, len, 3);
      });
    for (int zl = 1; zl <= 7; ++zl)
      enumerate(11, [&](hv::BitReader& br, uint32_t v, int& len) {
        int rb = 0;
        if (!hv::read_run_before(br, zl, rb)) return;
        len = static_cast<int>(br.bits_consumed());
        store(run_before_[zl], rb, v, len, 11);
      });
  }

  Code coeff_token(int nc, int t1, int tc) const {
    int c = nc == -1 ? 4 : nc < 2 ? 0 : nc < 4 ? 1 : nc < 8 ? 2 : 3;
    return get(coeff_token_[c], {t1, tc});
  }
  Code total_zeros(bool chroma_dc, int tc, int tz) const {
    return get(chroma_dc ? total_zeros_dc_[tc] : total_zeros_[tc], tz);
  }
  Code run_before(int zeros_left, int rb) const { return get(run_before_[zeros_left > 7 ? 7 : zeros_left], rb); }

 private:
  // decodes every max_len-bit pattern, a code is the leading bits that the decoder consumed
  template <typename F>
  static void enumerate(int max_len, F f) {
    for (uint32_t v = 0; v < (1u << max_len); ++v) {
      uint8_t buf[4] = {0, 0, 0, 0};
      uint32_t shifted = v << (32 - max_len);
      for (int i = 0; i < 4; ++i) buf[i] = static_cast<uint8_t>(shifted >> (24 - 8 * i));
      hv::SpanMem mem(buf, 4);
      hv::BitReader br(&mem, 0, 4);
      int len = 0;
      f(br, v, len);
      if (len > max_len) continue;
    }
  }
  template <typename K>
  static void store(std::map<K, Code>& m, const K& key, uint32_t v, int len, int max_len) {
    if (len < 1 || len > max_len || m.count(key)) return;
    m[key] = Code{v >> (max_len - len), len};
  }
  template <typename K>
  static Code get(const std::map<K, Code>& m, const K& k) {
    auto it = m.find(k);
    if (it == m.end()) {
      fprintf(stderr, "internal: no code for a requested symbol\n");
      exit(3);
    }
    return it->second;
  }

  std::map<std::pair<int, int>, Code> coeff_token_[5];
  std::map<int, Code> total_zeros_[16];
  std::map<int, Code> total_zeros_dc_[4];
  std::map<int, Code> run_before_[8];
};

enum Kind { K_I4X4, K_I16X16, K_PCM, K_I8X8, K_INTER };
enum PicType { PIC_P = 0, PIC_B = 1, PIC_I = 2 };

struct MbState {
  bool coded = false;
  int slice = -1;
  Kind kind = K_I4X4;
  int modes[16] = {};
  uint8_t total_luma[16] = {};
  uint8_t total_chroma[2][4] = {};

  // CABAC neighbour state
  int chroma_mode = 0;
  int cbp = 0;
  int qp_delta = 0;
  uint8_t total_luma_dc = 0;
  uint8_t total_chroma_dc[2] = {};
  bool skip = false;
  bool direct16 = false;
  bool transform_8x8 = false;
  bool direct8[4] = {};
  int ref_idx[2][4] = {{-1, -1, -1, -1}, {-1, -1, -1, -1}};
  int mvd[2][16][2] = {};
};

class Generator {
 public:
  explicit Generator(const Options& o) : opt_(o), rng_(o.seed) {
    w_ = (o.width + 15) / 16;
    h_ = (o.height + 15) / 16;
  }

  std::vector<uint8_t> run();

 private:
  int rnd(int lo, int hi) { return lo + static_cast<int>(rng_() % static_cast<uint64_t>(hi - lo + 1)); }
  bool chance(int pct) { return rnd(0, 99) < pct; }

  void nal(std::vector<uint8_t>& out, int ref_idc, int type, const std::vector<uint8_t>& rbsp);
  std::vector<uint8_t> sps();
  std::vector<uint8_t> pps();
  std::vector<uint8_t> slice(int pic, int first, int count, int qp, bool idr, bool ref, int frame_num, int parity);
  void pred_weight_table(BitWriter& bw);
  void write_ref_idx(BitWriter& bw, int list);
  void write_mvd(BitWriter& bw);
  bool write_inter_mb(BitWriter& bw, int cur, int& qp);
  void write_inter_residual(BitWriter& bw, int cur, int& qp, int cbp, bool allow_t8x8);

  bool mb_avail(int cur, int addr) const {
    return addr >= 0 && addr < cur && mbs_[addr].coded && mbs_[addr].slice == mbs_[cur].slice;
  }
  int nb_addr(int cur, int dx, int dy) const {
    int x = cur % w_ + dx, y = cur / w_ + dy;
    if (x < 0 || x >= w_ || y < 0) return -1;
    return y * w_ + x;
  }
  // sample availability of luma position (xN, yN) relative to the macroblock, for 4x4 block blk
  bool luma_avail(int cur, int xN, int yN, int blk, int* nb_mb = nullptr, int* nb_blk = nullptr) const;
  int total_of(int cur, int xN, int yN, bool chroma, int comp) const;
  int nc_luma(int cur, int blk) const;
  int nc_chroma(int cur, int comp, int blk) const;

  void residual(BitWriter& bw, const std::vector<int>& levels, int max_coeff, int nc);
  std::vector<int> random_levels(int count, int qp);
  void write_mb(BitWriter& bw, int cur, int& qp, int type_offset);

  // CABAC syntax elements, clause 9.3
  void cabac_mb_type(int cur, int type);
  void cabac_chroma_mode(int cur, int mode);
  void cabac_cbp(int cur, int cbp);
  void cabac_qp_delta(int cur, int delta);
  void cabac_residual(int cur, int cat, int comp, int blk, const std::vector<int>& levels, int max_coeff);
  void cabac_residual_8x8(const std::vector<int>& levels);
  bool coded_block_cond(int cur, int cat, int comp, int blk, int n) const;
  void cabac_skip(int cur, bool skip);
  void cabac_inter_mb_type(int cur, int type);
  void cabac_sub_mb_type(int type);
  void cabac_ref_idx(int cur, int list, int x, int y, int value);
  void cabac_mvd(int cur, int list, int x, int y, int w, int h);
  bool cabac_inter_mb(int cur, int& qp);

  // syntax elements of either entropy coder
  void put_chroma_mode(BitWriter& bw, int cur, int mode);
  void put_qp_delta(BitWriter& bw, int cur, int delta);
  void put_residual(BitWriter& bw, int cur, int cat, int comp, int blk, const std::vector<int>& levels, int max_coeff,
                    int nc);

  Options opt_;
  std::mt19937_64 rng_;
  VlcTables vlc_;
  int w_ = 0, h_ = 0;
  std::vector<MbState> mbs_;
  int pic_init_qp_ = 26;
  int chroma_qp_offset_ = 0;
  int second_chroma_qp_offset_ = 0;

  // current picture of an inter stream
  PicType pic_type_ = PIC_I;
  int num_ref_[2] = {0, 0};
  int ref_frames_ = 0;  // reference frames decoded so far, at most opt_.refs
  bool direct_spatial_ = true;
  bool long_term_marked_ = false;
  hv::CabacEncoder enc_;
  hv::CabacCtx ctx_[hv::CABAC_NUM_CTX];
};

void Generator::nal(std::vector<uint8_t>& out, int ref_idc, int type, const std::vector<uint8_t>& rbsp) {
  static const uint8_t start[4] = {0, 0, 0, 1};
  out.insert(out.end(), start, start + 4);
  out.push_back(static_cast<uint8_t>((ref_idc << 5) | type));
  int zeros = 0;
  for (uint8_t b : rbsp) {
    if (zeros >= 2 && b <= 3) {
      out.push_back(3);
      zeros = 0;
    }
    out.push_back(b);
    zeros = b == 0 ? zeros + 1 : 0;
  }
}

std::vector<uint8_t> Generator::sps() {
  BitWriter bw;
  bw.u(8, 100);
  bw.u(8, 0);
  bw.u(8, 51);
  bw.ue(0);
  bw.ue(opt_.mono ? 0 : 1);
  bw.ue(0);
  bw.ue(0);
  bw.u(1, 0);
  bw.u(1, 0);
  bw.ue(0);
  bw.ue(2);
  bw.ue(static_cast<uint32_t>(opt_.inter ? opt_.refs : 1));
  bw.u(1, 0);
  bw.ue(static_cast<uint32_t>(w_ - 1));
  bw.ue(static_cast<uint32_t>(opt_.field ? h_ / 2 - 1 : h_ - 1));
  bw.u(1, !opt_.field);
  if (opt_.field) bw.u(1, 0);  // mb_adaptive_frame_field_flag
  bw.u(1, opt_.no_inference ? 0 : 1);
  bool crop = opt_.crop_right || opt_.crop_bottom;
  bw.u(1, crop);
  if (crop) {
    int unit = opt_.mono ? 1 : 2;
    int unit_y = unit * (opt_.field ? 2 : 1);
    bw.ue(0);
    bw.ue(static_cast<uint32_t>(opt_.crop_right / unit));
    bw.ue(0);
    bw.ue(static_cast<uint32_t>(opt_.crop_bottom / unit_y));
  }
  bw.u(1, 0);
  bw.trailing();
  return bw.bytes();
}

std::vector<uint8_t> Generator::pps() {
  BitWriter bw;
  bw.ue(0);
  bw.ue(0);
  bw.u(1, opt_.cabac);
  bw.u(1, 0);
  bw.ue(0);
  bw.ue(0);
  bw.ue(0);
  bool explicit_weights = opt_.weights == "explicit" || opt_.weights == "extreme";
  bw.u(1, explicit_weights);
  bw.u(2, explicit_weights ? 1 : opt_.weights == "implicit" ? 2 : 0);
  bw.se(pic_init_qp_ - 26);
  bw.se(0);
  bw.se(chroma_qp_offset_);
  bw.u(1, 1);
  bw.u(1, opt_.cip);
  bw.u(1, 0);
  bw.u(1, opt_.t8x8_pps);
  bw.u(1, 0);
  bw.se(second_chroma_qp_offset_);
  bw.trailing();
  return bw.bytes();
}

bool Generator::luma_avail(int cur, int xN, int yN, int blk, int* nb_mb, int* nb_blk) const {
  int addr = -1;
  int x = xN, y = yN;
  if (xN < 0 && yN < 0) {
    addr = nb_addr(cur, -1, -1);
    x += 16;
    y += 16;
  } else if (xN < 0 && yN < 16) {
    addr = nb_addr(cur, -1, 0);
    x += 16;
  } else if (xN >= 0 && xN < 16 && yN < 0) {
    addr = nb_addr(cur, 0, -1);
    y += 16;
  } else if (xN >= 16 && yN < 0) {
    addr = nb_addr(cur, 1, -1);
    x -= 16;
    y += 16;
  } else if (xN >= 0 && xN < 16 && yN >= 0 && yN < 16) {
    int idx = 4 * ((yN / 8) * 2 + xN / 8) + ((yN % 8) / 4) * 2 + (xN % 8) / 4;
    if (blk >= 0 && idx >= blk) return false;
    if (nb_mb) *nb_mb = cur;
    if (nb_blk) *nb_blk = idx;
    return true;
  } else {
    return false;
  }
  if (!mb_avail(cur, addr)) return false;
  if (nb_mb) *nb_mb = addr;
  if (nb_blk) *nb_blk = 4 * ((y / 8) * 2 + x / 8) + ((y % 8) / 4) * 2 + (x % 8) / 4;
  return true;
}

int Generator::nc_luma(int cur, int blk) const {
  int bx = 4 * (((blk / 4) % 2) * 2 + (blk % 4) % 2), by = 4 * (((blk / 4) / 2) * 2 + (blk % 4) / 2);
  int ma = -1, ba = -1, mb = -1, bb = -1;
  bool a = luma_avail(cur, bx - 1, by, -1, &ma, &ba);
  bool b = luma_avail(cur, bx, by - 1, -1, &mb, &bb);
  auto total = [&](int m, int k) { return mbs_[m].kind == K_PCM ? 16 : mbs_[m].total_luma[k]; };
  int na = a ? total(ma, ba) : 0, nbv = b ? total(mb, bb) : 0;
  if (a && b) return (na + nbv + 1) >> 1;
  return a ? na : b ? nbv : 0;
}

int Generator::nc_chroma(int cur, int comp, int blk) const {
  int bx = blk % 2, by = blk / 2;
  int na = 0, nbv = 0;
  bool a = false, b = false;
  if (bx > 0) {
    a = true;
    na = mbs_[cur].total_chroma[comp][blk - 1];
  } else {
    int m = nb_addr(cur, -1, 0);
    if (mb_avail(cur, m)) {
      a = true;
      na = mbs_[m].kind == K_PCM ? 16 : mbs_[m].total_chroma[comp][by * 2 + 1];
    }
  }
  if (by > 0) {
    b = true;
    nbv = mbs_[cur].total_chroma[comp][blk - 2];
  } else {
    int m = nb_addr(cur, 0, -1);
    if (mb_avail(cur, m)) {
      b = true;
      nbv = mbs_[m].kind == K_PCM ? 16 : mbs_[m].total_chroma[comp][2 + bx];
    }
  }
  if (a && b) return (na + nbv + 1) >> 1;
  return a ? na : b ? nbv : 0;
}

// levels in coding order, index 0 is the first scan position of the block
void Generator::residual(BitWriter& bw, const std::vector<int>& levels, int max_coeff, int nc) {
  std::vector<int> nz;
  std::vector<int> runs;
  int last = -1;
  for (int i = 0; i < max_coeff; ++i)
    if (levels[i]) last = i;
  int total_zeros = 0;
  for (int i = 0; i <= last; ++i)
    if (!levels[i]) ++total_zeros;
  // reverse scan order, highest frequency first
  int run = 0;
  for (int i = last; i >= 0; --i) {
    if (levels[i]) {
      if (!nz.empty()) runs.push_back(run);
      nz.push_back(levels[i]);
      run = 0;
    } else {
      ++run;
    }
  }
  runs.push_back(run);
  int tc = static_cast<int>(nz.size());
  int t1 = 0;
  while (t1 < tc && t1 < 3 && (nz[t1] == 1 || nz[t1] == -1)) ++t1;
  Code ct = vlc_.coeff_token(nc, t1, tc);
  bw.u(ct.len, ct.bits);
  if (!tc) return;
  for (int i = 0; i < t1; ++i) bw.u(1, nz[i] < 0);
  int suffix_len = (tc > 10 && t1 < 3) ? 1 : 0;
  for (int i = t1; i < tc; ++i) {
    int level = nz[i];
    int code = level > 0 ? 2 * level - 2 : -2 * level - 1;
    if (i == t1 && t1 < 3) code -= 2;
    if (suffix_len == 0) {
      if (code < 14) {
        bw.u(code, 0);
        bw.u(1, 1);
      } else if (code < 30) {
        bw.u(14, 0);
        bw.u(1, 1);
        bw.u(4, static_cast<uint32_t>(code - 14));
      } else {
        bw.u(15, 0);
        bw.u(1, 1);
        bw.u(12, static_cast<uint32_t>(code - 30));
      }
    } else if (code < (15 << suffix_len)) {
      int prefix = code >> suffix_len;
      bw.u(prefix, 0);
      bw.u(1, 1);
      bw.u(suffix_len, static_cast<uint32_t>(code & ((1 << suffix_len) - 1)));
    } else {
      bw.u(15, 0);
      bw.u(1, 1);
      bw.u(12, static_cast<uint32_t>(code - (15 << suffix_len)));
    }
    if (suffix_len == 0) suffix_len = 1;
    if ((level < 0 ? -level : level) > (3 << (suffix_len - 1)) && suffix_len < 6) ++suffix_len;
  }
  if (tc < max_coeff) {
    Code tz = vlc_.total_zeros(max_coeff == 4, tc, total_zeros);
    bw.u(tz.len, tz.bits);
  }
  int zeros_left = total_zeros;
  for (int i = 0; i < tc - 1 && zeros_left > 0; ++i) {
    Code rb = vlc_.run_before(zeros_left, runs[i]);
    bw.u(rb.len, rb.bits);
    zeros_left -= runs[i];
  }
}

std::vector<int> Generator::random_levels(int count, int qp) {
  if (opt_.huge_levels) {
    std::vector<int> lv(count);
    for (auto& v : lv) v = chance(50) ? 32767 : -32768;
    return lv;
  }

  // keep every dequantised value small so no intermediate of the inverse transform overflows
  int max_level = 40 >> (qp / 6);
  if (max_level < 1) max_level = 1;
  std::vector<int> lv(count, 0);
  int n = rnd(0, 99) < 30 ? 0 : rnd(1, count < 6 ? count : 6);
  for (int k = 0; k < n; ++k) {
    int pos = rnd(0, count - 1);
    int mag = chance(60) ? 1 : rnd(1, max_level);
    lv[pos] = chance(50) ? mag : -mag;
  }
  return lv;
}

// ctxIdxOffset and ctxBlockCat, tables 9-34 and 9-40
enum {
  CTX_MB_TYPE_I = 3,
  CTX_SKIP_P = 11,
  CTX_MB_TYPE_P = 14,
  CTX_MB_TYPE_P_INTRA = 17,
  CTX_SKIP_B = 24,
  CTX_MB_TYPE_B = 27,
  CTX_MB_TYPE_B_INTRA = 32,
  CTX_SUB_TYPE_P = 21,
  CTX_SUB_TYPE_B = 36,
  CTX_MVD_X = 40,
  CTX_MVD_Y = 47,
  CTX_REF_IDX = 54,
  CTX_QP_DELTA = 60,
  CTX_CHROMA_MODE = 64,
  CTX_PREV_INTRA_MODE = 68,
  CTX_REM_INTRA_MODE = 69,
  CTX_CBP_LUMA = 73,
  CTX_CBP_CHROMA = 77,
  CTX_CODED_BLOCK = 85,
  CTX_SIG = 105,
  CTX_LAST = 166,
  CTX_ABS_LEVEL = 227,
  CTX_SIG_FIELD = 277,
  CTX_LAST_FIELD = 338,
  CTX_TRANSFORM_8X8 = 399,
  CTX_SIG_8X8 = 402,
  CTX_LAST_8X8 = 417,
  CTX_ABS_LEVEL_8X8 = 426,
  CTX_SIG_8X8_FIELD = 436,
  CTX_LAST_8X8_FIELD = 451,
};
enum { CAT_LUMA_DC = 0, CAT_LUMA_AC = 1, CAT_LUMA_4X4 = 2, CAT_CHROMA_DC = 3, CAT_CHROMA_AC = 4 };
const int kCodedBlockCatOffset[5] = {0, 4, 8, 12, 16};
const int kSigCatOffset[5] = {0, 15, 29, 44, 47};
const int kAbsCatOffset[5] = {0, 10, 20, 30, 39};

// bins of the syntax elements whose contexts do not depend on the picture
// structure, shared with the MBAFF writer of hv_fieldgen
void cabac_exp_golomb_bins(hv::CabacEncoder& enc, int value, int k) {
  while (value >= (1 << k)) {
    enc.bypass(1);
    value -= 1 << k;
    ++k;
  }
  enc.bypass(0);
  while (k--) enc.bypass((value >> k) & 1);
}

// mb_type of I slices, 0 I_NxN, 1 to 24 Intra16x16, 25 I_PCM
void cabac_intra_mb_type_bins(hv::CabacEncoder& enc, hv::CabacCtx* ctx, int inc, int type) {
  enc.decision(ctx[CTX_MB_TYPE_I + inc], type != 0);
  if (type == 0) return;
  enc.terminate(type == 25);
  if (type == 25) return;
  int chroma = ((type - 1) / 4) % 3;
  enc.decision(ctx[CTX_MB_TYPE_I + 3], type >= 13);
  enc.decision(ctx[CTX_MB_TYPE_I + 4], chroma != 0);
  if (chroma) enc.decision(ctx[CTX_MB_TYPE_I + 5], chroma == 2);
  int mode = (type - 1) % 4;
  enc.decision(ctx[CTX_MB_TYPE_I + 6], mode >> 1);
  enc.decision(ctx[CTX_MB_TYPE_I + 7], mode & 1);
}

void cabac_chroma_mode_bins(hv::CabacEncoder& enc, hv::CabacCtx* ctx, int inc, int mode) {
  enc.decision(ctx[CTX_CHROMA_MODE + inc], mode > 0);
  if (mode > 0) enc.decision(ctx[CTX_CHROMA_MODE + 3], mode > 1);
  if (mode > 1) enc.decision(ctx[CTX_CHROMA_MODE + 3], mode > 2);
}

void cabac_qp_delta_bins(hv::CabacEncoder& enc, hv::CabacCtx* ctx, int inc, int delta) {
  int mapped = delta > 0 ? 2 * delta - 1 : -2 * delta;
  for (int k = 0; k <= mapped; ++k) enc.decision(ctx[CTX_QP_DELTA + (k == 0 ? inc : k == 1 ? 2 : 3)], k < mapped);
}

// intra mb_type after the prefix of a P or B slice, base 17 or 32
void cabac_intra_suffix_bins(hv::CabacEncoder& enc, hv::CabacCtx* ctx, int base, int type) {
  enc.decision(ctx[base], type != 0);
  if (type == 0) return;
  enc.terminate(type == 25);
  if (type == 25) return;
  int chroma = ((type - 1) / 4) % 3, mode = (type - 1) % 4;
  enc.decision(ctx[base + 1], type >= 13);
  enc.decision(ctx[base + 2], chroma != 0);
  if (chroma) enc.decision(ctx[base + 2], chroma == 2);
  enc.decision(ctx[base + 3], mode >> 1);
  enc.decision(ctx[base + 3], mode & 1);
}

// inter mb_type of P slices, 0 to 3
void cabac_p_mb_type_bins(hv::CabacEncoder& enc, hv::CabacCtx* ctx, int type) {
  static const int kBins[4][2] = {{0, 0}, {1, 1}, {1, 0}, {0, 1}};
  enc.decision(ctx[CTX_MB_TYPE_P], 0);
  enc.decision(ctx[CTX_MB_TYPE_P + 1], kBins[type][0]);
  enc.decision(ctx[CTX_MB_TYPE_P + (kBins[type][0] ? 3 : 2)], kBins[type][1]);
}

void cabac_p_sub_mb_type_bins(hv::CabacEncoder& enc, hv::CabacCtx* ctx, int type) {
  enc.decision(ctx[CTX_SUB_TYPE_P], type == 0);
  if (type == 0) return;
  enc.decision(ctx[CTX_SUB_TYPE_P + 1], type != 1);
  if (type != 1) enc.decision(ctx[CTX_SUB_TYPE_P + 2], type == 2);
}

void cabac_ref_idx_bins(hv::CabacEncoder& enc, hv::CabacCtx* ctx, int inc, int value) {
  for (int k = 0; k <= value; ++k) enc.decision(ctx[CTX_REF_IDX + (k == 0 ? inc : k == 1 ? 4 : 5)], k < value);
}

// one mvd component, sum being the absMvdComp sum of neighbours A and B
void cabac_mvd_bins(hv::CabacEncoder& enc, hv::CabacCtx* ctx, int base, int sum, int value) {
  int abs_value = std::abs(value);
  int prefix = std::min(abs_value, 9);
  for (int k = 0; k <= prefix && k < 9; ++k) {
    int inc = k == 0 ? (sum < 3 ? 0 : sum > 32 ? 2 : 1) : k < 4 ? k + 2 : 6;
    enc.decision(ctx[base + inc], k < prefix);
  }
  if (abs_value >= 9) cabac_exp_golomb_bins(enc, abs_value - 9, 3);
  if (abs_value) enc.bypass(value < 0);
}

// significance map and levels of a 4x4 or DC block whose coded_block_flag is 1
void cabac_level_bins(hv::CabacEncoder& enc, hv::CabacCtx* ctx, int cat, bool field, const std::vector<int>& levels,
                      int max_coeff) {
  int last = -1;
  for (int i = 0; i < max_coeff; ++i)
    if (levels[i]) last = i;
  for (int i = 0; i < max_coeff - 1; ++i) {
    int ctx_inc = cat == CAT_CHROMA_DC ? (i < 2 ? i : 2) : i;
    enc.decision(ctx[(field ? CTX_SIG_FIELD : CTX_SIG) + kSigCatOffset[cat] + ctx_inc], levels[i] != 0);
    if (!levels[i]) continue;
    enc.decision(ctx[(field ? CTX_LAST_FIELD : CTX_LAST) + kSigCatOffset[cat] + ctx_inc], i == last);
    if (i == last) break;
  }
  int eq1 = 0, gt1 = 0;
  int base = CTX_ABS_LEVEL + kAbsCatOffset[cat];
  for (int i = last; i >= 0; --i) {
    if (!levels[i]) continue;
    int abs_minus1 = (levels[i] < 0 ? -levels[i] : levels[i]) - 1;
    enc.decision(ctx[base + (gt1 ? 0 : std::min(4, 1 + eq1))], abs_minus1 > 0);
    if (abs_minus1 > 0) {
      int inc1 = 5 + std::min(cat == CAT_CHROMA_DC ? 3 : 4, gt1);
      for (int k = 1; k < 14; ++k) {
        enc.decision(ctx[base + inc1], k < abs_minus1);
        if (k >= abs_minus1) break;
      }
      if (abs_minus1 >= 14) cabac_exp_golomb_bins(enc, abs_minus1 - 14, 0);
    }
    if (abs_minus1)
      ++gt1;
    else
      ++eq1;
    enc.bypass(levels[i] < 0);
  }
}

// type 0 I_NxN, 1 to 24 Intra16x16, 25 I_PCM, tables 9-36 and 9-37
void Generator::cabac_mb_type(int cur, int type) {
  if (pic_type_ != PIC_I) {
    // intra prefix, then the suffix with its own contexts
    int base = CTX_MB_TYPE_P_INTRA;
    if (pic_type_ == PIC_P) {
      enc_.decision(ctx_[CTX_MB_TYPE_P], 1);
    } else {
      int inc = 0;
      for (int dx = -1; dx <= 0; ++dx) {
        int n = nb_addr(cur, dx, dx ? 0 : -1);
        if (mb_avail(cur, n) && !mbs_[n].skip && !mbs_[n].direct16) ++inc;
      }
      static const int kBins[6] = {1, 1, 1, 1, 0, 1};
      for (int k = 0; k < 6; ++k) enc_.decision(ctx_[CTX_MB_TYPE_B + (k == 0 ? inc : k < 3 ? k + 2 : 5)], kBins[k]);
      base = CTX_MB_TYPE_B_INTRA;
    }
    cabac_intra_suffix_bins(enc_, ctx_, base, type);
    return;
  }
  int inc = 0;
  for (int dx = -1; dx <= 0; ++dx) {
    int n = nb_addr(cur, dx, dx ? 0 : -1);
    if (mb_avail(cur, n) && mbs_[n].kind != K_I4X4 && mbs_[n].kind != K_I8X8) ++inc;
  }
  cabac_intra_mb_type_bins(enc_, ctx_, inc, type);
}

void Generator::cabac_chroma_mode(int cur, int mode) {
  int inc = 0;
  for (int dx = -1; dx <= 0; ++dx) {
    int n = nb_addr(cur, dx, dx ? 0 : -1);
    if (mb_avail(cur, n) && mbs_[n].kind != K_PCM && mbs_[n].chroma_mode != 0) ++inc;
  }
  cabac_chroma_mode_bins(enc_, ctx_, inc, mode);
}

// prefix bins of the luma 8x8 blocks, then the chroma suffix
void Generator::cabac_cbp(int cur, int cbp) {
  int luma = cbp & 15, chroma = cbp >> 4;
  for (int b8 = 0; b8 < 4; ++b8) {
    int bx = b8 % 2, by = b8 / 2;
    int cond[2];
    for (int n = 0; n < 2; ++n) {
      int x = bx - (n == 0), y = by - (n == 1);
      if (x >= 0 && y >= 0) {
        cond[n] = ((luma >> (2 * y + x)) & 1) == 0;
        continue;
      }
      int m = nb_addr(cur, x < 0 ? -1 : 0, y < 0 ? -1 : 0);
      int b8n = 2 * (y < 0 ? 1 : y) + (x < 0 ? 1 : x);
      if (!mb_avail(cur, m) || mbs_[m].kind == K_PCM)
        cond[n] = 0;
      else
        cond[n] = ((mbs_[m].cbp >> b8n) & 1) == 0;
    }
    enc_.decision(ctx_[CTX_CBP_LUMA + cond[0] + 2 * cond[1]], (luma >> b8) & 1);
  }
  if (opt_.mono) return;
  int c[2][2];
  for (int n = 0; n < 2; ++n) {
    int m = nb_addr(cur, n == 0 ? -1 : 0, n == 0 ? 0 : -1);
    int v = !mb_avail(cur, m) ? 0 : mbs_[m].kind == K_PCM ? 2 : mbs_[m].cbp >> 4;
    c[n][0] = v != 0;
    c[n][1] = v == 2;
  }
  enc_.decision(ctx_[CTX_CBP_CHROMA + c[0][0] + 2 * c[1][0]], chroma != 0);
  if (chroma) enc_.decision(ctx_[CTX_CBP_CHROMA + 4 + c[0][1] + 2 * c[1][1]], chroma == 2);
}

void Generator::cabac_qp_delta(int cur, int delta) {
  int prev = cur - 1;
  int inc = prev >= 0 && mb_avail(cur, prev) && mbs_[prev].kind != K_PCM && mbs_[prev].qp_delta != 0;
  cabac_qp_delta_bins(enc_, ctx_, inc, delta);
}

// condTermFlagN of coded_block_flag for neighbour n (0 left, 1 above)
bool Generator::coded_block_cond(int cur, int cat, int comp, int blk, int n) const {
  int m = -1, k = 0;
  if (cat == CAT_LUMA_DC || cat == CAT_CHROMA_DC) {
    int a = nb_addr(cur, n == 0 ? -1 : 0, n == 0 ? 0 : -1);
    if (mb_avail(cur, a)) m = a;
  } else if (cat == CAT_CHROMA_AC) {
    int x = blk % 2 - (n == 0), y = blk / 2 - (n == 1);
    if (x >= 0 && y >= 0) {
      m = cur;
      k = 2 * y + x;
    } else {
      int a = nb_addr(cur, x < 0 ? -1 : 0, y < 0 ? -1 : 0);
      if (mb_avail(cur, a)) m = a;
      k = 2 * (y < 0 ? 1 : y) + (x < 0 ? 1 : x);
    }
  } else {
    int bx = 4 * (((blk / 4) % 2) * 2 + (blk % 4) % 2), by = 4 * (((blk / 4) / 2) * 2 + (blk % 4) / 2);
    if (!luma_avail(cur, bx - (n == 0), by - (n == 1), -1, &m, &k)) m = -1;
  }
  if (m < 0) return mbs_[cur].kind != K_INTER;
  const MbState& s = mbs_[m];
  if (s.kind == K_PCM) return true;
  switch (cat) {
    case CAT_LUMA_DC:
      return s.kind == K_I16X16 && s.total_luma_dc > 0;
    case CAT_CHROMA_DC:
      return (s.cbp >> 4) != 0 && s.total_chroma_dc[comp] > 0;
    case CAT_CHROMA_AC:
      return (s.cbp >> 4) == 2 && s.total_chroma[comp][k] > 0;
    default:
      return ((s.cbp >> (k / 4)) & 1) && s.total_luma[k] > 0;
  }
}

// residual_block_cabac
void Generator::cabac_residual(int cur, int cat, int comp, int blk, const std::vector<int>& levels, int max_coeff) {
  int last = -1;
  for (int i = 0; i < max_coeff; ++i)
    if (levels[i]) last = i;
  int inc = coded_block_cond(cur, cat, comp, blk, 0) + 2 * coded_block_cond(cur, cat, comp, blk, 1);
  enc_.decision(ctx_[CTX_CODED_BLOCK + kCodedBlockCatOffset[cat] + inc], last >= 0);
  if (last >= 0) cabac_level_bins(enc_, ctx_, cat, opt_.field, levels, max_coeff);
}

// residual_block_cabac of an 8x8 block, which has no coded_block_flag in 4:2:0
void Generator::cabac_residual_8x8(const std::vector<int>& levels) {
  int last = -1;
  for (int i = 0; i < 64; ++i)
    if (levels[i]) last = i;
  for (int i = 0; i < 63; ++i) {
    int sig = (opt_.field ? CTX_SIG_8X8_FIELD : CTX_SIG_8X8) + hv::kCabacSig8x8[opt_.field][i];
    enc_.decision(ctx_[sig], levels[i] != 0);
    if (!levels[i]) continue;
    enc_.decision(ctx_[(opt_.field ? CTX_LAST_8X8_FIELD : CTX_LAST_8X8) + hv::kCabacLast8x8[i]], i == last);
    if (i == last) break;
  }
  int eq1 = 0, gt1 = 0;
  for (int i = last; i >= 0; --i) {
    if (!levels[i]) continue;
    int abs_minus1 = (levels[i] < 0 ? -levels[i] : levels[i]) - 1;
    enc_.decision(ctx_[CTX_ABS_LEVEL_8X8 + (gt1 ? 0 : std::min(4, 1 + eq1))], abs_minus1 > 0);
    if (abs_minus1 > 0) {
      for (int k = 1; k < 14; ++k) {
        enc_.decision(ctx_[CTX_ABS_LEVEL_8X8 + 5 + std::min(4, gt1)], k < abs_minus1);
        if (k >= abs_minus1) break;
      }
      if (abs_minus1 >= 14) cabac_exp_golomb_bins(enc_, abs_minus1 - 14, 0);
    }
    if (abs_minus1)
      ++gt1;
    else
      ++eq1;
    enc_.bypass(levels[i] < 0);
  }
}

void Generator::cabac_skip(int cur, bool skip) {
  int inc = 0;
  for (int dx = -1; dx <= 0; ++dx) {
    int n = nb_addr(cur, dx, dx ? 0 : -1);
    if (mb_avail(cur, n) && !mbs_[n].skip) ++inc;
  }
  enc_.decision(ctx_[(pic_type_ == PIC_P ? CTX_SKIP_P : CTX_SKIP_B) + inc], skip);
}

// inter mb_type of P slices (0 to 3) and B slices (0 to 22), table 9-37
void Generator::cabac_inter_mb_type(int cur, int type) {
  if (pic_type_ == PIC_P) {
    cabac_p_mb_type_bins(enc_, ctx_, type);
    return;
  }
  int inc = 0;
  for (int dx = -1; dx <= 0; ++dx) {
    int n = nb_addr(cur, dx, dx ? 0 : -1);
    if (mb_avail(cur, n) && !mbs_[n].skip && !mbs_[n].direct16) ++inc;
  }
  enc_.decision(ctx_[CTX_MB_TYPE_B + inc], type != 0);
  if (type == 0) return;
  enc_.decision(ctx_[CTX_MB_TYPE_B + 3], type > 2);
  if (type <= 2) {
    enc_.decision(ctx_[CTX_MB_TYPE_B + 5], type - 1);
    return;
  }
  int bits = type <= 10 ? type - 3 : type == 11 ? 14 : type == 22 ? 15 : (type + 4) >> 1;
  enc_.decision(ctx_[CTX_MB_TYPE_B + 4], (bits >> 3) & 1);
  for (int k = 2; k >= 0; --k) enc_.decision(ctx_[CTX_MB_TYPE_B + 5], (bits >> k) & 1);
  if (type >= 12 && type <= 21) enc_.decision(ctx_[CTX_MB_TYPE_B + 5], (type + 4) & 1);
}

// sub_mb_type, table 9-38
void Generator::cabac_sub_mb_type(int type) {
  if (pic_type_ == PIC_P) {
    cabac_p_sub_mb_type_bins(enc_, ctx_, type);
    return;
  }
  enc_.decision(ctx_[CTX_SUB_TYPE_B], type != 0);
  if (type == 0) return;
  enc_.decision(ctx_[CTX_SUB_TYPE_B + 1], type > 2);
  if (type <= 2) {
    enc_.decision(ctx_[CTX_SUB_TYPE_B + 3], type - 1);
    return;
  }
  enc_.decision(ctx_[CTX_SUB_TYPE_B + 2], type >= 7);
  if (type >= 11) {
    enc_.decision(ctx_[CTX_SUB_TYPE_B + 3], 1);
    enc_.decision(ctx_[CTX_SUB_TYPE_B + 3], type - 11);
    return;
  }
  int rest = type >= 7 ? type - 7 : type - 3;
  if (type >= 7) enc_.decision(ctx_[CTX_SUB_TYPE_B + 3], 0);
  enc_.decision(ctx_[CTX_SUB_TYPE_B + 3], rest >> 1);
  enc_.decision(ctx_[CTX_SUB_TYPE_B + 3], rest & 1);
}

// ref_idx of the partition whose upper-left luma sample is (x, y)
void Generator::cabac_ref_idx(int cur, int list, int x, int y, int value) {
  int inc = 0;
  for (int n = 0; n < 2; ++n) {
    int m = -1, k = 0;
    if (!luma_avail(cur, x - (n == 0), y - (n == 1), -1, &m, &k)) continue;
    const MbState& s = mbs_[m];
    if (s.kind == K_INTER && !s.skip && !s.direct8[k / 4] && s.ref_idx[list][k / 4] > 0) inc += n ? 2 : 1;
  }
  cabac_ref_idx_bins(enc_, ctx_, inc, value);
}

// Only one difference in five is far, as in the CAVLC writer.
void Generator::cabac_mvd(int cur, int list, int x, int y, int w, int h) {
  MbState& mb = mbs_[cur];
  int value[2];
  for (int c = 0; c < 2; ++c) value[c] = opt_.far && chance(20) ? rnd(-1600, 1600) : rnd(-24, 24);
  if (opt_.mvd_overflow && chance(5)) value[rnd(0, 1)] = chance(50) ? rnd(32768, 40000) : rnd(-40000, -32769);
  for (int c = 0; c < 2; ++c) {
    int sum = 0;
    for (int n = 0; n < 2; ++n) {
      int m = -1, k = 0;
      if (!luma_avail(cur, x - (n == 0), y - (n == 1), -1, &m, &k)) continue;
      if (mbs_[m].kind == K_INTER) sum += std::abs(mbs_[m].mvd[list][k][c]);
    }
    cabac_mvd_bins(enc_, ctx_, c ? CTX_MVD_Y : CTX_MVD_X, sum, value[c]);
  }
  for (int yy = y; yy < y + h; yy += 4)
    for (int xx = x; xx < x + w; xx += 4) {
      int b = 4 * ((yy / 8) * 2 + xx / 8) + ((yy % 8) / 4) * 2 + (xx % 8) / 4;
      mb.mvd[list][b][0] = value[0];
      mb.mvd[list][b][1] = value[1];
    }
}

// false leaves the macroblock to the intra writer
bool Generator::cabac_inter_mb(int cur, int& qp) {
  if (chance(15)) return false;
  static const int kBPred[22][2] = {{0, 0}, {1, 0}, {2, 0}, {3, 0}, {1, 1}, {1, 1}, {2, 2}, {2, 2},
                                    {1, 2}, {1, 2}, {2, 1}, {2, 1}, {1, 3}, {1, 3}, {2, 3}, {2, 3},
                                    {3, 1}, {3, 1}, {3, 2}, {3, 2}, {3, 3}, {3, 3}};
  static const int kBSubPred[13] = {0, 1, 2, 3, 1, 1, 2, 2, 3, 3, 1, 2, 3};
  static const int kSubShape[2][13] = {{0, 1, 2, 3}, {0, 0, 0, 0, 1, 2, 1, 2, 1, 2, 3, 3, 3}};
  static const int kShapeW[4] = {8, 8, 4, 4};
  static const int kShapeH[4] = {8, 4, 8, 4};
  MbState& mb = mbs_[cur];
  bool b = pic_type_ == PIC_B;
  int mb_type = b ? rnd(0, 22) : rnd(0, 3);
  mb.kind = K_INTER;
  cabac_skip(cur, false);
  cabac_inter_mb_type(cur, mb_type);
  bool allow_t8x8 = true;

  if ((!b && mb_type == 3) || (b && mb_type == 22)) {
    int sub[4];
    for (int i = 0; i < 4; ++i) {
      sub[i] = b ? rnd(0, 12) : rnd(0, 3);
      cabac_sub_mb_type(sub[i]);
      mb.direct8[i] = b && sub[i] == 0;
      int shape = kSubShape[b][sub[i]];
      if (shape != 0 || (mb.direct8[i] && opt_.no_inference)) allow_t8x8 = false;
    }
    for (int l = 0; l < 2; ++l)
      for (int i = 0; i < 4; ++i) {
        int pred = b ? kBSubPred[sub[i]] : 1;
        if (!(pred & (1 << l))) continue;
        int v = num_ref_[l] > 1 ? rnd(0, num_ref_[l] - 1) : 0;
        if (num_ref_[l] > 1) cabac_ref_idx(cur, l, (i % 2) * 8, (i / 2) * 8, v);
        mb.ref_idx[l][i] = v;
      }
    for (int l = 0; l < 2; ++l)
      for (int i = 0; i < 4; ++i) {
        int pred = b ? kBSubPred[sub[i]] : 1;
        if (!(pred & (1 << l))) continue;
        int shape = kSubShape[b][sub[i]], w = kShapeW[shape], h = kShapeH[shape];
        for (int y = 0; y < 8; y += h)
          for (int x = 0; x < 8; x += w) cabac_mvd(cur, l, (i % 2) * 8 + x, (i / 2) * 8 + y, w, h);
      }
  } else if (b && mb_type == 0) {
    mb.direct16 = true;
    for (auto& d : mb.direct8) d = true;
    if (opt_.no_inference) allow_t8x8 = false;
  } else {
    int partition = b ? (mb_type <= 3 ? 0 : 1 + mb_type % 2) : mb_type;
    int parts = partition == 0 ? 1 : 2;
    int w = partition == 2 ? 8 : 16, h = partition == 1 ? 8 : 16;
    for (int l = 0; l < 2; ++l)
      for (int i = 0; i < parts; ++i) {
        if (!((b ? kBPred[mb_type][i] : 1) & (1 << l))) continue;
        int x = partition == 2 ? 8 * i : 0, y = partition == 1 ? 8 * i : 0;
        int v = num_ref_[l] > 1 ? rnd(0, num_ref_[l] - 1) : 0;
        if (num_ref_[l] > 1) cabac_ref_idx(cur, l, x, y, v);
        for (int b8 = 0; b8 < 4; ++b8)
          if ((b8 % 2) * 8 >= x && (b8 % 2) * 8 < x + w && (b8 / 2) * 8 >= y && (b8 / 2) * 8 < y + h)
            mb.ref_idx[l][b8] = v;
      }
    for (int l = 0; l < 2; ++l)
      for (int i = 0; i < parts; ++i)
        if ((b ? kBPred[mb_type][i] : 1) & (1 << l))
          cabac_mvd(cur, l, partition == 2 ? 8 * i : 0, partition == 1 ? 8 * i : 0, w, h);
  }

  // coded_block_pattern, transform size and residual
  int cbp = rnd(0, 15) | ((opt_.mono ? 0 : rnd(0, 2)) << 4);
  if (chance(20)) cbp = 0;
  int cbp_luma = cbp % 16, cbp_chroma = cbp / 16;
  cabac_cbp(cur, cbp);
  mb.cbp = cbp;
  if (cbp_luma && opt_.t8x8_pps && allow_t8x8) {
    int a = nb_addr(cur, -1, 0), above = nb_addr(cur, 0, -1);
    int inc = (mb_avail(cur, a) && mbs_[a].transform_8x8) + (mb_avail(cur, above) && mbs_[above].transform_8x8);
    mb.transform_8x8 = chance(50);
    enc_.decision(ctx_[CTX_TRANSFORM_8X8 + inc], mb.transform_8x8);
  }
  if (cbp) {
    int delta = chance(30) ? rnd(-4, 4) : 0;
    if (qp + delta < 0 || qp + delta > 51) delta = 0;
    cabac_qp_delta(cur, delta);
    mb.qp_delta = delta;
    qp += delta;
  }
  BitWriter unused;
  for (int blk = 0; blk < 16; ++blk) {
    if (!(cbp_luma & (1 << (blk / 4)))) continue;
    if (mb.transform_8x8) {
      if (blk % 4) continue;
      std::vector<int> lv = random_levels(64, qp);
      bool any = false;
      for (int v : lv) any |= v != 0;
      if (!any) lv[rnd(0, 63)] = chance(50) ? 1 : -1;
      cabac_residual_8x8(lv);
      int count = 0;
      for (int v : lv) count += v != 0;
      for (int k = 0; k < 4; ++k) mb.total_luma[blk + k] = static_cast<uint8_t>(count);
      continue;
    }
    put_residual(unused, cur, CAT_LUMA_4X4, 0, blk, random_levels(16, qp), 16, 0);
  }
  if (!opt_.mono) {
    if (cbp_chroma)
      for (int comp = 0; comp < 2; ++comp) put_residual(unused, cur, CAT_CHROMA_DC, comp, 0, random_levels(4, qp), 4, -1);
    if (cbp_chroma == 2)
      for (int comp = 0; comp < 2; ++comp)
        for (int blk = 0; blk < 4; ++blk)
          put_residual(unused, cur, CAT_CHROMA_AC, comp, blk, random_levels(15, qp), 15, 0);
  }
  mb.coded = true;
  return true;
}

void Generator::put_chroma_mode(BitWriter& bw, int cur, int mode) {
  mbs_[cur].chroma_mode = mode;
  if (opt_.cabac)
    cabac_chroma_mode(cur, mode);
  else
    bw.ue(static_cast<uint32_t>(mode));
}

void Generator::put_qp_delta(BitWriter& bw, int cur, int delta) {
  if (opt_.cabac)
    cabac_qp_delta(cur, delta);
  else
    bw.se(delta);
  mbs_[cur].qp_delta = delta;
}

// levels in coding order, the non-zero count goes to the macroblock state
void Generator::put_residual(BitWriter& bw, int cur, int cat, int comp, int blk, const std::vector<int>& levels,
                             int max_coeff, int nc) {
  if (opt_.cabac)
    cabac_residual(cur, cat, comp, blk, levels, max_coeff);
  else
    residual(bw, levels, max_coeff, nc);
  int t = 0;
  for (int v : levels) t += v != 0;
  MbState& mb = mbs_[cur];
  if (cat == CAT_LUMA_DC)
    mb.total_luma_dc = static_cast<uint8_t>(t);
  else if (cat == CAT_CHROMA_DC)
    mb.total_chroma_dc[comp] = static_cast<uint8_t>(t);
  else if (cat == CAT_CHROMA_AC)
    mb.total_chroma[comp][blk] = static_cast<uint8_t>(t);
  else
    mb.total_luma[blk] = static_cast<uint8_t>(t);
}

void Generator::write_mb(BitWriter& bw, int cur, int& qp, int type_offset) {
  MbState& mb = mbs_[cur];
  int a = nb_addr(cur, -1, 0), b = nb_addr(cur, 0, -1), d = nb_addr(cur, -1, -1);
  bool av_a = mb_avail(cur, a), av_b = mb_avail(cur, b), av_d = mb_avail(cur, d);
  bool chroma = !opt_.mono;

  if (opt_.cabac && pic_type_ != PIC_I) cabac_skip(cur, false);

  if (chance(opt_.pcm_pct)) {
    mb.kind = K_PCM;
    if (opt_.cabac) {
      // the encoder flush ends with a 1 bit before the zero alignment
      cabac_mb_type(cur, 25);
      while (!enc_.byte_aligned()) enc_.put_bits(0, 1);
    } else {
      bw.ue(static_cast<uint32_t>(type_offset + 25));
      while (!bw.aligned()) bw.bit(0);
    }
    int samples = chroma ? 384 : 256;
    for (int i = 0; i < samples; ++i) {
      uint32_t v = chance(5) ? 0 : static_cast<uint32_t>(rnd(0, 255));
      if (opt_.cabac)
        enc_.put_bits(v, 8);
      else
        bw.u(8, v);
    }
    if (opt_.cabac) enc_.start();
    for (auto& t : mb.total_luma) t = 16;
    for (auto& c : mb.total_chroma)
      for (auto& t : c) t = 16;
    mb.total_luma_dc = 16;
    mb.total_chroma_dc[0] = mb.total_chroma_dc[1] = 16;
    mb.cbp = 0x2f;
    mb.coded = true;
    return;
  }

  auto chroma_mode = [&]() {
    std::vector<int> ok = {0};
    if (av_a) ok.push_back(1);
    if (av_b) ok.push_back(2);
    if (av_a && av_b && av_d) ok.push_back(3);
    return ok[rnd(0, static_cast<int>(ok.size()) - 1)];
  };

  int cbp_chroma = chroma ? rnd(0, 2) : 0;
  int delta = chance(30) ? rnd(-4, 4) : 0;
  if (qp + delta < 0 || qp + delta > 51) delta = 0;

  if (chance(opt_.i16_pct)) {
    mb.kind = K_I16X16;
    std::vector<int> ok = {2};
    if (av_b) ok.push_back(0);
    if (av_a) ok.push_back(1);
    if (av_a && av_b && av_d) ok.push_back(3);
    int mode = ok[rnd(0, static_cast<int>(ok.size()) - 1)];
    bool luma_ac = chance(50);
    int type = 1 + mode + 4 * cbp_chroma + (luma_ac ? 12 : 0);
    mb.cbp = (luma_ac ? 15 : 0) | (cbp_chroma << 4);
    if (opt_.cabac)
      cabac_mb_type(cur, type);
    else
      bw.ue(static_cast<uint32_t>(type_offset + type));
    if (chroma) put_chroma_mode(bw, cur, chroma_mode());
    put_qp_delta(bw, cur, delta);
    qp += delta;
    put_residual(bw, cur, CAT_LUMA_DC, 0, 0, random_levels(16, qp), 16, nc_luma(cur, 0));
    for (int blk = 0; blk < 16; ++blk) {
      if (!luma_ac) {
        mb.total_luma[blk] = 0;
        continue;
      }
      put_residual(bw, cur, CAT_LUMA_AC, 0, blk, random_levels(15, qp), 15, nc_luma(cur, blk));
    }
  } else {
    // I8x8 macroblocks are written in CABAC streams only
    bool t8 = opt_.cabac && opt_.t8x8_pps && chance(50);
    mb.kind = t8 ? K_I8X8 : K_I4X4;
    mb.transform_8x8 = t8;
    if (opt_.cabac) {
      cabac_mb_type(cur, 0);
      if (opt_.t8x8_pps) {
        int inc = (av_a && mbs_[a].transform_8x8) + (av_b && mbs_[b].transform_8x8);
        enc_.decision(ctx_[CTX_TRANSFORM_8X8 + inc], t8);
      }
    } else {
      bw.ue(static_cast<uint32_t>(type_offset));
      if (opt_.t8x8_pps) bw.u(1, 0);
    }
    for (int blk = 0; blk < 16; blk += t8 ? 4 : 1) {
      int bx = 4 * (((blk / 4) % 2) * 2 + (blk % 4) % 2), by = 4 * (((blk / 4) / 2) * 2 + (blk % 4) / 2);
      int ma = -1, ba = -1, mbb = -1, bb = -1;
      bool la = luma_avail(cur, bx - 1, by, blk, &ma, &ba);
      bool lb = luma_avail(cur, bx, by - 1, blk, &mbb, &bb);
      bool ld = luma_avail(cur, bx - 1, by - 1, blk);
      std::vector<int> ok = {2};
      if (lb) {
        ok.push_back(0);
        ok.push_back(3);
        ok.push_back(7);
      }
      if (la) {
        ok.push_back(1);
        ok.push_back(8);
      }
      if (la && lb && ld) {
        ok.push_back(4);
        ok.push_back(5);
        ok.push_back(6);
      }
      int mode = ok[rnd(0, static_cast<int>(ok.size()) - 1)];
      int pred = 2;
      // an 8x8 neighbour holds its mode in each of its 4x4 blocks
      if (la && lb) {
        auto nxn = [&](int m) { return mbs_[m].kind == K_I4X4 || mbs_[m].kind == K_I8X8; };
        int ma_mode = nxn(ma) ? mbs_[ma].modes[ba] : 2;
        int mb_mode = nxn(mbb) ? mbs_[mbb].modes[bb] : 2;
        pred = ma_mode < mb_mode ? ma_mode : mb_mode;
      }
      int rem = mode < pred ? mode : mode - 1;
      if (opt_.cabac) {
        enc_.decision(ctx_[CTX_PREV_INTRA_MODE], mode == pred);
        if (mode != pred)
          for (int k = 0; k < 3; ++k) enc_.decision(ctx_[CTX_REM_INTRA_MODE], (rem >> k) & 1);
      } else if (mode == pred) {
        bw.u(1, 1);
      } else {
        bw.u(1, 0);
        bw.u(3, static_cast<uint32_t>(rem));
      }
      for (int k = 0; k < (t8 ? 4 : 1); ++k) mb.modes[blk + k] = mode;
    }
    if (chroma) put_chroma_mode(bw, cur, chroma_mode());
    int cbp_luma = rnd(0, 15);
    int cbp = cbp_luma | (cbp_chroma << 4);
    if (opt_.cabac) {
      cabac_cbp(cur, cbp);
    } else {
      const uint8_t* table = chroma ? hv::kCbpIntra420 : hv::kCbpIntraMono;
      int entries = chroma ? 48 : 16;
      int code = -1;
      for (int k = 0; k < entries; ++k)
        if (table[k] == cbp) code = k;
      bw.ue(static_cast<uint32_t>(code));
    }
    mb.cbp = cbp;
    if (cbp) {
      put_qp_delta(bw, cur, delta);
      qp += delta;
    }
    for (int blk = 0; blk < 16; ++blk) {
      if (!(cbp_luma & (1 << (blk / 4)))) {
        mb.total_luma[blk] = 0;
        continue;
      }
      if (t8) {
        if (blk % 4) continue;
        // an 8x8 block has no coded_block_flag, so it carries at least one level
        std::vector<int> lv = random_levels(64, qp);
        bool any = false;
        for (int v : lv) any |= v != 0;
        if (!any) lv[rnd(0, 63)] = chance(50) ? 1 : -1;
        cabac_residual_8x8(lv);
        int t = 0;
        for (int v : lv) t += v != 0;
        for (int k = 0; k < 4; ++k) mb.total_luma[blk + k] = static_cast<uint8_t>(t);
        continue;
      }
      put_residual(bw, cur, CAT_LUMA_4X4, 0, blk, random_levels(16, qp), 16, nc_luma(cur, blk));
    }
  }

  if (chroma) {
    if (cbp_chroma)
      for (int comp = 0; comp < 2; ++comp) put_residual(bw, cur, CAT_CHROMA_DC, comp, 0, random_levels(4, qp), 4, -1);
    for (int comp = 0; comp < 2; ++comp)
      for (int blk = 0; blk < 4; ++blk) {
        if (cbp_chroma < 2) {
          mb.total_chroma[comp][blk] = 0;
          continue;
        }
        put_residual(bw, cur, CAT_CHROMA_AC, comp, blk, random_levels(15, qp), 15, nc_chroma(cur, comp, blk));
      }
  }
  mb.coded = true;
}

// Bi-predicted weights must sum to at most 127 or 128, so B slices keep
// every weight, the default 1 << denom included, within [-64, 64].
// The extreme setting draws denominators, weights and offsets mostly from
// the ends of their ranges.
void Generator::pred_weight_table(BitWriter& bw) {
  bool b = pic_type_ == PIC_B;
  bool extreme = opt_.weights == "extreme";
  int max_denom = b ? 6 : 7;
  auto draw_denom = [&]() { return extreme ? (chance(50) ? 0 : max_denom) : rnd(0, max_denom); };
  int luma_denom = draw_denom(), chroma_denom = draw_denom();
  auto weight = [&](int denom) {
    int lo = extreme ? -128 : -(1 << denom), hi = extreme ? 127 : 2 << denom;
    if (b) lo = std::max(lo, -64), hi = std::min(hi, 64);
    if (extreme && chance(70)) return chance(50) ? lo : hi;
    return std::min(127, rnd(lo, hi));
  };
  auto offset = [&]() {
    if (!extreme) return rnd(-40, 40);
    return chance(70) ? (chance(50) ? -128 : 127) : rnd(-128, 127);
  };
  bw.ue(static_cast<uint32_t>(luma_denom));
  if (!opt_.mono) bw.ue(static_cast<uint32_t>(chroma_denom));
  for (int l = 0; l < (b ? 2 : 1); ++l)
    for (int i = 0; i < num_ref_[l]; ++i) {
      bool luma = chance(extreme ? 90 : 70);
      bw.u(1, luma);
      if (luma) {
        bw.se(weight(luma_denom));
        bw.se(offset());
      }
      if (opt_.mono) continue;
      bool chroma = chance(extreme ? 90 : 60);
      bw.u(1, chroma);
      if (chroma)
        for (int c = 0; c < 2; ++c) {
          bw.se(weight(chroma_denom));
          bw.se(offset());
        }
    }
}

void Generator::write_ref_idx(BitWriter& bw, int list) {
  int n = num_ref_[list];
  if (n < 2) return;
  int v = rnd(0, n - 1);
  if (n == 2)
    bw.u(1, v ? 0 : 1);
  else
    bw.ue(static_cast<uint32_t>(v));
}

// Only one difference in five is far and median prediction follows the
// neighbours, so vectors stay within about a thousand samples of the
// picture, well inside the 16-bit range of ffmpeg and the motion store.
void Generator::write_mvd(BitWriter& bw) {
  for (int c = 0; c < 2; ++c) {
    int v = opt_.far && chance(20) ? rnd(-1600, 1600) : rnd(-24, 24);
    bw.se(v);
  }
}

// false leaves the macroblock to the intra writer
bool Generator::write_inter_mb(BitWriter& bw, int cur, int& qp) {
  if (chance(15)) return false;
  static const int kBPred[23][2] = {{0, 0}, {1, 0}, {2, 0}, {3, 0}, {1, 1}, {1, 1}, {2, 2}, {2, 2},
                                    {1, 2}, {1, 2}, {2, 1}, {2, 1}, {1, 3}, {1, 3}, {2, 3}, {2, 3},
                                    {3, 1}, {3, 1}, {3, 2}, {3, 2}, {3, 3}, {3, 3}, {0, 0}};
  static const int kBSubPred[13] = {0, 1, 2, 3, 1, 1, 2, 2, 3, 3, 1, 2, 3};
  static const int kBSubParts[13] = {0, 1, 1, 1, 2, 2, 2, 2, 2, 2, 4, 4, 4};
  static const int kPSubParts[4] = {1, 2, 2, 4};
  bool b = pic_type_ == PIC_B;
  int mb_type = b ? rnd(0, 22) : rnd(0, 4);
  bw.ue(static_cast<uint32_t>(mb_type));
  bool allow_t8x8 = true;

  if ((!b && mb_type >= 3) || (b && mb_type == 22)) {
    int sub[4];
    for (int i = 0; i < 4; ++i) {
      sub[i] = b ? rnd(0, 12) : rnd(0, 3);
      bw.ue(static_cast<uint32_t>(sub[i]));
      int parts = b ? kBSubParts[sub[i]] : kPSubParts[sub[i]];
      if (parts > 1 || (parts == 0 && opt_.no_inference)) allow_t8x8 = false;
    }
    for (int l = 0; l < 2; ++l)
      for (int i = 0; i < 4; ++i) {
        int pred = b ? kBSubPred[sub[i]] : 1;
        if ((pred & (1 << l)) && !(!b && mb_type == 4)) write_ref_idx(bw, l);
      }
    for (int l = 0; l < 2; ++l)
      for (int i = 0; i < 4; ++i) {
        int pred = b ? kBSubPred[sub[i]] : 1;
        int parts = b ? kBSubParts[sub[i]] : kPSubParts[sub[i]];
        if (pred & (1 << l))
          for (int j = 0; j < parts; ++j) write_mvd(bw);
      }
  } else if (!(b && mb_type == 0)) {
    int parts = (b ? (mb_type <= 3 ? 1 : 2) : (mb_type == 0 ? 1 : 2));
    for (int l = 0; l < 2; ++l)
      for (int i = 0; i < parts; ++i)
        if ((b ? kBPred[mb_type][i] : 1) & (1 << l)) write_ref_idx(bw, l);
    for (int l = 0; l < 2; ++l)
      for (int i = 0; i < parts; ++i)
        if ((b ? kBPred[mb_type][i] : 1) & (1 << l)) write_mvd(bw);
  } else if (opt_.no_inference) {
    allow_t8x8 = false;
  }

  int cbp = rnd(0, 15) | ((opt_.mono ? 0 : rnd(0, 2)) << 4);
  if (chance(20)) cbp = 0;
  write_inter_residual(bw, cur, qp, cbp, allow_t8x8);
  return true;
}

void Generator::write_inter_residual(BitWriter& bw, int cur, int& qp, int cbp, bool allow_t8x8) {
  MbState& mb = mbs_[cur];
  mb.kind = K_INTER;
  const uint8_t* table = opt_.mono ? hv::kCbpInterMono : hv::kCbpInter420;
  int entries = opt_.mono ? 16 : 48;
  int code = -1;
  for (int k = 0; k < entries; ++k)
    if (table[k] == cbp) code = k;
  bw.ue(static_cast<uint32_t>(code));
  int cbp_luma = cbp % 16, cbp_chroma = cbp / 16;
  if (cbp_luma && opt_.t8x8_pps && allow_t8x8) bw.u(1, rnd(0, 1));
  if (cbp) {
    int delta = chance(30) ? rnd(-4, 4) : 0;
    if (qp + delta < 0 || qp + delta > 51) delta = 0;
    bw.se(delta);
    qp += delta;
  }
  for (int blk = 0; blk < 16; ++blk) {
    if (!(cbp_luma & (1 << (blk / 4)))) {
      mb.total_luma[blk] = 0;
      continue;
    }
    std::vector<int> lv = random_levels(16, qp);
    residual(bw, lv, 16, nc_luma(cur, blk));
    int t = 0;
    for (int v : lv) t += v != 0;
    mb.total_luma[blk] = static_cast<uint8_t>(t);
  }
  if (!opt_.mono) {
    if (cbp_chroma)
      for (int comp = 0; comp < 2; ++comp) residual(bw, random_levels(4, qp), 4, -1);
    for (int comp = 0; comp < 2; ++comp)
      for (int blk = 0; blk < 4; ++blk) {
        if (cbp_chroma < 2) {
          mb.total_chroma[comp][blk] = 0;
          continue;
        }
        std::vector<int> lv = random_levels(15, qp);
        residual(bw, lv, 15, nc_chroma(cur, comp, blk));
        int t = 0;
        for (int v : lv) t += v != 0;
        mb.total_chroma[comp][blk] = static_cast<uint8_t>(t);
      }
  }
  mb.coded = true;
}

// parity 0 for a frame, 1 for a top and 2 for a bottom field
std::vector<uint8_t> Generator::slice(int pic, int first, int count, int qp, bool idr, bool ref, int frame_num,
                                      int parity) {
  BitWriter bw;

  // intra-only P and B slices of CABAC streams, with both options P and B pictures alternate
  bool intra_inter = !idr && (opt_.p_slices || opt_.b_slices);
  if (opt_.p_slices || opt_.b_slices) {
    bool b = intra_inter && opt_.b_slices && (!opt_.p_slices || pic % 2 == 0);
    pic_type_ = !intra_inter ? PIC_I : b ? PIC_B : PIC_P;
    num_ref_[0] = num_ref_[1] = 1;
  }

  bw.ue(static_cast<uint32_t>(first));
  // slice types 5 to 9 would promise one type for every slice of the picture
  bw.ue(static_cast<uint32_t>((opt_.mixed_slices ? 0 : 5) + pic_type_));
  bw.ue(0);
  bw.u(4, static_cast<uint32_t>(frame_num));
  if (opt_.field) {
    bw.u(1, parity != 0);
    if (parity) bw.u(1, parity == 2);
  }
  if (idr) bw.ue(static_cast<uint32_t>(pic & 1));
  if (pic_type_ == PIC_B) bw.u(1, intra_inter ? 1 : direct_spatial_);
  if (pic_type_ != PIC_I) {
    bw.u(1, !intra_inter);
    if (!intra_inter) {
      bw.ue(static_cast<uint32_t>(num_ref_[0] - 1));
      if (pic_type_ == PIC_B) bw.ue(static_cast<uint32_t>(num_ref_[1] - 1));
    }
    bw.u(1, 0);
    if (pic_type_ == PIC_B) bw.u(1, 0);
  }
  if ((opt_.weights == "explicit" || opt_.weights == "extreme") && pic_type_ != PIC_I) pred_weight_table(bw);
  if (ref) {
    if (idr) {
      bw.u(1, 0);
      bw.u(1, 0);
    } else if (opt_.long_term && pic == 1) {
      // picture 1 becomes long-term frame index 0 and stays a reference
      bw.u(1, 1);
      bw.ue(4);
      bw.ue(1);
      bw.ue(6);
      bw.ue(0);
      bw.ue(0);
    } else {
      bw.u(1, 0);
    }
  }
  int cabac_init_idc = opt_.cabac && pic_type_ != PIC_I ? rnd(0, 2) : 0;
  if (opt_.cabac && pic_type_ != PIC_I) bw.ue(static_cast<uint32_t>(cabac_init_idc));
  bw.se(qp - pic_init_qp_);
  int idc = opt_.deblock >= 0 ? opt_.deblock : rnd(0, 2);
  bw.ue(static_cast<uint32_t>(idc));
  if (idc != 1) {
    bw.se(rnd(-6, 6));
    bw.se(rnd(-6, 6));
  }

  // CAVLC intra slices
  if (!opt_.cabac && pic_type_ == PIC_I) {
    for (int k = 0; k < count; ++k) {
      mbs_[first + k].slice = first;
      write_mb(bw, first + k, qp, 0);
    }
    bw.trailing();
    return bw.bytes();
  }

  // CAVLC inter slices
  if (!opt_.cabac) {
    int run = 0;
    for (int k = 0; k < count; ++k) {
      MbState& mb = mbs_[first + k];
      mb.slice = first;
      if (chance(opt_.skip_pct)) {
        mb.kind = K_INTER;
        mb.coded = true;
        ++run;
        continue;
      }
      bw.ue(static_cast<uint32_t>(run));
      run = 0;
      if (!write_inter_mb(bw, first + k, qp)) write_mb(bw, first + k, qp, pic_type_ == PIC_B ? 23 : 5);
    }
    if (run) bw.ue(static_cast<uint32_t>(run));
    bw.trailing();
    return bw.bytes();
  }

  // CABAC data follows the header from the next byte on
  while (!bw.aligned()) bw.bit(1);
  int kind = pic_type_ == PIC_P ? hv::SLICE_P : pic_type_ == PIC_B ? hv::SLICE_B : hv::SLICE_I;
  hv::cabac_init_contexts(ctx_, kind, cabac_init_idc, qp);
  enc_ = hv::CabacEncoder();
  enc_.start();
  for (int k = 0; k < count; ++k) {
    MbState& mb = mbs_[first + k];
    mb.slice = first;
    if (!opt_.inter || pic_type_ == PIC_I) {
      write_mb(bw, first + k, qp, 0);
    } else if (chance(opt_.skip_pct)) {
      cabac_skip(first + k, true);
      mb.kind = K_INTER;
      mb.skip = true;
      mb.direct16 = pic_type_ == PIC_B;
      for (auto& d : mb.direct8) d = mb.direct16;
      mb.coded = true;
    } else if (!cabac_inter_mb(first + k, qp)) {
      write_mb(bw, first + k, qp, 0);
    }
    enc_.terminate(k == count - 1);
  }
  enc_.finish();
  std::vector<uint8_t> rbsp = bw.bytes();
  rbsp.insert(rbsp.end(), enc_.bytes().begin(), enc_.bytes().end());
  return rbsp;
}

std::vector<uint8_t> Generator::run() {
  std::vector<uint8_t> out;
  chroma_qp_offset_ = rnd(-6, 6);
  second_chroma_qp_offset_ = rnd(-6, 6);
  pic_init_qp_ = rnd(opt_.qp_min, opt_.qp_max);
  nal(out, 3, 7, sps());
  nal(out, 3, 8, pps());
  int total = w_ * h_ / (opt_.field ? 2 : 1);
  int prev_ref_frame_num = 0;
  for (int pic = 0; pic < opt_.frames; ++pic) {
    bool ref = pic == 0 || opt_.field || !opt_.nonref || (pic % 2 == 0);
    int frame_num = pic == 0 ? 0 : (prev_ref_frame_num + 1) & 15;
    if (ref) prev_ref_frame_num = frame_num;

    // picture type and reference counts of an inter stream
    pic_type_ = PIC_I;
    if (opt_.inter && pic > 0) {
      pic_type_ = chance(50) ? PIC_B : PIC_P;
      num_ref_[0] = rnd(1, ref_frames_);
      num_ref_[1] = pic_type_ == PIC_B ? rnd(1, ref_frames_) : 0;
      // the long-term frame is last in the lists, so half the pictures use all references
      if (opt_.long_term && chance(50)) num_ref_[0] = num_ref_[1] = ref_frames_;
      if (pic_type_ != PIC_B) num_ref_[1] = 0;
      direct_spatial_ = opt_.direct == "spatial" || (opt_.direct == "random" && chance(50));
      // one list 0 entry past the decoded references, which the reference table marks invalid
      if (opt_.invalid_ref) num_ref_[0] = ref_frames_ + 1;
    }

    // a frame, or a top field and a bottom field that is never IDR
    for (int parity = opt_.field ? 1 : 0; parity <= (opt_.field ? 2 : 0); ++parity) {
      bool idr = pic == 0 && parity < 2;
      mbs_.assign(total, MbState());

      // slice layout
      std::vector<std::pair<int, int>> layout;
      int pos = 0;
      while (pos < total) {
        int n = total;
        if (opt_.slices == "rows") n = w_;
        else if (opt_.slices == "mb1") n = 1;
        else if (opt_.slices == "random") n = rnd(1, 2 * w_);
        else if (opt_.slices != "one") n = (total + atoi(opt_.slices.c_str()) - 1) / atoi(opt_.slices.c_str());
        if (n < 1) n = 1;
        if (pos + n > total) n = total - pos;
        layout.push_back({pos, n});
        pos += n;
      }

      // with mixed slices every second slice of a B picture is a P slice
      std::vector<std::vector<uint8_t>> slices;
      PicType picture_type = pic_type_;
      for (size_t k = 0; k < layout.size(); ++k) {
        if (opt_.mixed_slices && picture_type == PIC_B) pic_type_ = k % 2 ? PIC_P : PIC_B;
        slices.push_back(slice(pic, layout[k].first, layout[k].second, rnd(opt_.qp_min, opt_.qp_max), idr, ref,
                               frame_num, parity));
      }
      pic_type_ = picture_type;

      // damage, applied to the RBSP so start codes stay intact
      int type = idr ? 5 : 1;
      std::vector<int> order;
      for (size_t k = 0; k < slices.size(); ++k) order.push_back(static_cast<int>(k));
      for (int k = 0; k < opt_.corrupt; ++k) {
        auto& s = slices[rnd(0, static_cast<int>(slices.size()) - 1)];
        if (s.size() < 4) continue;
        for (int f = 0; f < 3; ++f) s[rnd(2, static_cast<int>(s.size()) - 1)] ^= static_cast<uint8_t>(1 << rnd(0, 7));
      }
      for (int k = 0; k < opt_.truncate; ++k) {
        auto& s = slices[rnd(0, static_cast<int>(slices.size()) - 1)];
        if (s.size() > 4) s.resize(s.size() / 2 + 1);
      }
      for (int k = 0; k < opt_.drop && order.size() > 1; ++k)
        order.erase(order.begin() + rnd(1, static_cast<int>(order.size()) - 1));
      for (int k = 0; k < opt_.backward && order.size() > 1; ++k) {
        int at = rnd(1, static_cast<int>(order.size()) - 1);
        order.insert(order.begin() + at + 1, order[rnd(0, at)]);
      }
      for (int k : order) {
        nal(out, ref ? 2 : 0, type, slices[k]);
        // cabac_zero_word with its emulation prevention byte
        for (int z = 0; z < opt_.zero_words; ++z) out.insert(out.end(), {0, 0, 3});
      }
    }
    if (pic == 0) ref_frames_ = 0;
    if (ref && ref_frames_ < opt_.refs) ++ref_frames_;
  }
  return out;
}

}  // namespace

int main(int argc, char** argv) {
  Options o;
  for (int i = 1; i < argc; ++i) {
    std::string a = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) usage(("missing value for " + a).c_str());
      return argv[++i];
    };
    if (a == "--out") o.out = value();
    else if (a == "--seed") o.seed = strtoull(value().c_str(), nullptr, 0);
    else if (a == "--size") {
      std::string v = value();
      if (sscanf(v.c_str(), "%dx%d", &o.width, &o.height) != 2) usage("--size wants WxH");
    } else if (a == "--frames") o.frames = atoi(value().c_str());
    else if (a == "--mono") o.mono = true;
    else if (a == "--cip") o.cip = true;
    else if (a == "--t8x8") o.t8x8_pps = true;
    else if (a == "--nonref") o.nonref = true;
    else if (a == "--pcm-pct") o.pcm_pct = atoi(value().c_str());
    else if (a == "--i16-pct") o.i16_pct = atoi(value().c_str());
    else if (a == "--slices") o.slices = value();
    else if (a == "--deblock") o.deblock = atoi(value().c_str());
    else if (a == "--qp") {
      std::string v = value();
      if (sscanf(v.c_str(), "%d:%d", &o.qp_min, &o.qp_max) != 2) usage("--qp wants MIN:MAX");
    } else if (a == "--crop") {
      std::string v = value();
      if (sscanf(v.c_str(), "%d:%d", &o.crop_right, &o.crop_bottom) != 2) usage("--crop wants R:B");
    } else if (a == "--corrupt") o.corrupt = atoi(value().c_str());
    else if (a == "--truncate") o.truncate = atoi(value().c_str());
    else if (a == "--backward") o.backward = atoi(value().c_str());
    else if (a == "--drop") o.drop = atoi(value().c_str());
    else if (a == "--inter") o.inter = true;
    else if (a == "--refs") o.refs = atoi(value().c_str());
    else if (a == "--weights") o.weights = value();
    else if (a == "--direct") o.direct = value();
    else if (a == "--no-inference") o.no_inference = true;
    else if (a == "--long-term") o.long_term = true;
    else if (a == "--far") o.far = true;
    else if (a == "--mvd-overflow") o.mvd_overflow = true;
    else if (a == "--invalid-ref") o.invalid_ref = true;
    else if (a == "--huge-levels") o.huge_levels = true;
    else if (a == "--skip-pct") o.skip_pct = atoi(value().c_str());
    else if (a == "--cabac") o.cabac = true;
    else if (a == "--zero-words") o.zero_words = atoi(value().c_str());
    else if (a == "--field") o.field = true;
    else if (a == "--p-slices") o.p_slices = true;
    else if (a == "--b-slices") o.b_slices = true;
    else if (a == "--mixed-slices") o.mixed_slices = true;
    else usage(("unknown option " + a).c_str());
  }
  if (o.out.empty()) usage("no --out given");
  if (o.inter && (o.cip || o.nonref)) usage("--inter does not combine with --cip or --nonref");
  if (o.inter && (o.field || o.p_slices || o.b_slices)) usage("--inter writes frames, without --p-slices or --b-slices");
  // frame_num has four bits, so a sixteenth short-term frame would repeat the current frame_num
  if (o.refs < 1 || o.refs > 15) usage("--refs must be 1 to 15");
  if (o.long_term && o.refs < 2) usage("--long-term needs --refs 2 or more");
  if (o.width < 48 || o.height < 48 || o.width % 16 || o.height % 16) usage("--size must be whole macroblocks, at least 48");
  if (o.field && (o.height < 96 || o.height % 32))
    usage("--field needs a height of whole macroblock pairs, at least 96");
  if ((o.p_slices || o.b_slices) && !o.cabac) usage("--p-slices and --b-slices need --cabac");
  if (o.mvd_overflow && !(o.inter && o.cabac)) usage("--mvd-overflow needs --inter and --cabac");
  if (o.invalid_ref && !o.inter) usage("--invalid-ref needs --inter");
  if (o.mixed_slices && !o.inter) usage("--mixed-slices needs --inter");
  Generator g(o);
  std::vector<uint8_t> bytes = g.run();
  FILE* f = fopen(o.out.c_str(), "wb");
  if (!f || fwrite(bytes.data(), 1, bytes.size(), f) != bytes.size()) {
    fprintf(stderr, "cannot write %s\n", o.out.c_str());
    return 1;
  }
  fclose(f);
  return 0;
}
