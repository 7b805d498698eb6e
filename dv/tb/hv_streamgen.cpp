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
};

[[noreturn]] void usage(const char* why) {
  fprintf(stderr,
          "error: %s\n"
          "usage: hv_streamgen --out FILE [--seed N] [--size WxH] [--frames N] [--mono] [--cip] [--t8x8]\n"
          "                    [--nonref] [--pcm-pct P] [--i16-pct P] [--slices one|rows|mb1|random|N]\n"
          "                    [--deblock 0|1|2] [--qp MIN:MAX] [--crop R:B] [--corrupt K] [--truncate K]\n"
          "                    [--backward K] [--drop K] [--inter] [--refs N] [--weights none|explicit|implicit]\n"
          "                    [--direct spatial|temporal|random] [--no-inference] [--long-term] [--far]\n"
          "                    [--skip-pct P]\n",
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

enum Kind { K_I4X4, K_I16X16, K_PCM, K_INTER };
enum PicType { PIC_P = 0, PIC_B = 1, PIC_I = 2 };

struct MbState {
  bool coded = false;
  int slice = -1;
  Kind kind = K_I4X4;
  int modes[16] = {};
  uint8_t total_luma[16] = {};
  uint8_t total_chroma[2][4] = {};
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
  std::vector<uint8_t> slice(int pic, int first, int count, int qp, bool idr, bool ref, int frame_num);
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
  bw.ue(static_cast<uint32_t>(h_ - 1));
  bw.u(1, 1);
  bw.u(1, opt_.no_inference ? 0 : 1);
  bool crop = opt_.crop_right || opt_.crop_bottom;
  bw.u(1, crop);
  if (crop) {
    int unit = opt_.mono ? 1 : 2;
    bw.ue(0);
    bw.ue(static_cast<uint32_t>(opt_.crop_right / unit));
    bw.ue(0);
    bw.ue(static_cast<uint32_t>(opt_.crop_bottom / unit));
  }
  bw.u(1, 0);
  bw.trailing();
  return bw.bytes();
}

std::vector<uint8_t> Generator::pps() {
  BitWriter bw;
  bw.ue(0);
  bw.ue(0);
  bw.u(1, 0);
  bw.u(1, 0);
  bw.ue(0);
  bw.ue(0);
  bw.ue(0);
  bw.u(1, opt_.weights == "explicit");
  bw.u(2, opt_.weights == "explicit" ? 1 : opt_.weights == "implicit" ? 2 : 0);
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

void Generator::write_mb(BitWriter& bw, int cur, int& qp, int type_offset) {
  MbState& mb = mbs_[cur];
  int a = nb_addr(cur, -1, 0), b = nb_addr(cur, 0, -1), d = nb_addr(cur, -1, -1);
  bool av_a = mb_avail(cur, a), av_b = mb_avail(cur, b), av_d = mb_avail(cur, d);
  bool chroma = !opt_.mono;

  if (chance(opt_.pcm_pct)) {
    mb.kind = K_PCM;
    bw.ue(static_cast<uint32_t>(type_offset + 25));
    while (!bw.aligned()) bw.bit(0);
    int samples = chroma ? 384 : 256;
    for (int i = 0; i < samples; ++i) bw.u(8, chance(5) ? 0 : static_cast<uint32_t>(rnd(0, 255)));
    for (auto& t : mb.total_luma) t = 16;
    for (auto& c : mb.total_chroma)
      for (auto& t : c) t = 16;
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
    bw.ue(static_cast<uint32_t>(type_offset + 1 + mode + 4 * cbp_chroma + (luma_ac ? 12 : 0)));
    if (chroma) bw.ue(static_cast<uint32_t>(chroma_mode()));
    bw.se(delta);
    qp += delta;
    residual(bw, random_levels(16, qp), 16, nc_luma(cur, 0));
    for (int blk = 0; blk < 16; ++blk) {
      if (!luma_ac) {
        mb.total_luma[blk] = 0;
        continue;
      }
      std::vector<int> lv = random_levels(15, qp);
      int nc = nc_luma(cur, blk);
      residual(bw, lv, 15, nc);
      int t = 0;
      for (int v : lv) t += v != 0;
      mb.total_luma[blk] = static_cast<uint8_t>(t);
    }
  } else {
    mb.kind = K_I4X4;
    bw.ue(static_cast<uint32_t>(type_offset));
    if (opt_.t8x8_pps) bw.u(1, 0);
    for (int blk = 0; blk < 16; ++blk) {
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
      if (la && lb) {
        int ma_mode = mbs_[ma].kind == K_I4X4 ? mbs_[ma].modes[ba] : 2;
        int mb_mode = mbs_[mbb].kind == K_I4X4 ? mbs_[mbb].modes[bb] : 2;
        pred = ma_mode < mb_mode ? ma_mode : mb_mode;
      }
      if (mode == pred) {
        bw.u(1, 1);
      } else {
        bw.u(1, 0);
        bw.u(3, static_cast<uint32_t>(mode < pred ? mode : mode - 1));
      }
      mb.modes[blk] = mode;
    }
    if (chroma) bw.ue(static_cast<uint32_t>(chroma_mode()));
    int cbp_luma = rnd(0, 15);
    int cbp = cbp_luma | (cbp_chroma << 4);
    const uint8_t* table = chroma ? hv::kCbpIntra420 : hv::kCbpIntraMono;
    int entries = chroma ? 48 : 16;
    int code = -1;
    for (int k = 0; k < entries; ++k)
      if (table[k] == cbp) code = k;
    bw.ue(static_cast<uint32_t>(code));
    if (cbp) {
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
  }

  if (chroma) {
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

// Bi-predicted weights must sum to at most 127 or 128, so B slices keep
// every weight, the default 1 << denom included, within [-64, 64].
void Generator::pred_weight_table(BitWriter& bw) {
  bool b = pic_type_ == PIC_B;
  int max_denom = b ? 6 : 7;
  int luma_denom = rnd(0, max_denom), chroma_denom = rnd(0, max_denom);
  auto weight = [&](int denom) {
    int lo = -(1 << denom), hi = 2 << denom;
    if (b) lo = std::max(lo, -64), hi = std::min(hi, 64);
    return std::min(127, rnd(lo, hi));
  };
  bw.ue(static_cast<uint32_t>(luma_denom));
  if (!opt_.mono) bw.ue(static_cast<uint32_t>(chroma_denom));
  for (int l = 0; l < (b ? 2 : 1); ++l)
    for (int i = 0; i < num_ref_[l]; ++i) {
      bool luma = chance(70);
      bw.u(1, luma);
      if (luma) {
        bw.se(weight(luma_denom));
        bw.se(rnd(-40, 40));
      }
      if (opt_.mono) continue;
      bool chroma = chance(60);
      bw.u(1, chroma);
      if (chroma)
        for (int c = 0; c < 2; ++c) {
          bw.se(weight(chroma_denom));
          bw.se(rnd(-40, 40));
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

std::vector<uint8_t> Generator::slice(int pic, int first, int count, int qp, bool idr, bool ref, int frame_num) {
  BitWriter bw;
  bw.ue(static_cast<uint32_t>(first));
  bw.ue(static_cast<uint32_t>(5 + pic_type_));
  bw.ue(0);
  bw.u(4, static_cast<uint32_t>(frame_num));
  if (idr) bw.ue(static_cast<uint32_t>(pic & 1));
  if (pic_type_ == PIC_B) bw.u(1, direct_spatial_);
  if (pic_type_ != PIC_I) {
    bw.u(1, 1);
    bw.ue(static_cast<uint32_t>(num_ref_[0] - 1));
    if (pic_type_ == PIC_B) bw.ue(static_cast<uint32_t>(num_ref_[1] - 1));
    bw.u(1, 0);
    if (pic_type_ == PIC_B) bw.u(1, 0);
  }
  if ((opt_.weights == "explicit" && pic_type_ != PIC_I)) pred_weight_table(bw);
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
  bw.se(qp - pic_init_qp_);
  int idc = opt_.deblock >= 0 ? opt_.deblock : rnd(0, 2);
  bw.ue(static_cast<uint32_t>(idc));
  if (idc != 1) {
    bw.se(rnd(-6, 6));
    bw.se(rnd(-6, 6));
  }
  if (pic_type_ == PIC_I) {
    for (int k = 0; k < count; ++k) {
      mbs_[first + k].slice = first;
      write_mb(bw, first + k, qp, 0);
    }
  } else {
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
  }
  bw.trailing();
  return bw.bytes();
}

std::vector<uint8_t> Generator::run() {
  std::vector<uint8_t> out;
  chroma_qp_offset_ = rnd(-6, 6);
  second_chroma_qp_offset_ = rnd(-6, 6);
  pic_init_qp_ = rnd(opt_.qp_min, opt_.qp_max);
  nal(out, 3, 7, sps());
  nal(out, 3, 8, pps());
  int total = w_ * h_;
  int prev_ref_frame_num = 0;
  for (int pic = 0; pic < opt_.frames; ++pic) {
    bool idr = pic == 0;
    bool ref = idr || !opt_.nonref || (pic % 2 == 0);
    int frame_num = idr ? 0 : (prev_ref_frame_num + 1) & 15;
    if (ref) prev_ref_frame_num = frame_num;
    mbs_.assign(total, MbState());
    pic_type_ = PIC_I;
    if (opt_.inter && !idr) {
      pic_type_ = chance(50) ? PIC_B : PIC_P;
      num_ref_[0] = rnd(1, ref_frames_);
      num_ref_[1] = pic_type_ == PIC_B ? rnd(1, ref_frames_) : 0;
      // the long-term frame is last in the lists, so half the pictures use all references
      if (opt_.long_term && chance(50)) num_ref_[0] = num_ref_[1] = ref_frames_;
      if (pic_type_ != PIC_B) num_ref_[1] = 0;
      direct_spatial_ = opt_.direct == "spatial" || (opt_.direct == "random" && chance(50));
    }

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

    std::vector<std::vector<uint8_t>> slices;
    for (auto& s : layout) slices.push_back(slice(pic, s.first, s.second, rnd(opt_.qp_min, opt_.qp_max), idr, ref, frame_num));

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
    for (int k = 0; k < opt_.drop && order.size() > 1; ++k) order.erase(order.begin() + rnd(1, static_cast<int>(order.size()) - 1));
    for (int k = 0; k < opt_.backward && order.size() > 1; ++k) {
      int at = rnd(1, static_cast<int>(order.size()) - 1);
      order.insert(order.begin() + at + 1, order[rnd(0, at)]);
    }
    for (int k : order) nal(out, ref ? 2 : 0, type, slices[k]);
    if (idr) ref_frames_ = 0;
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
    else if (a == "--skip-pct") o.skip_pct = atoi(value().c_str());
    else usage(("unknown option " + a).c_str());
  }
  if (o.out.empty()) usage("no --out given");
  if (o.inter && (o.cip || o.nonref)) usage("--inter does not combine with --cip or --nonref");
  // frame_num has four bits, so a sixteenth short-term frame would repeat the current frame_num
  if (o.refs < 1 || o.refs > 15) usage("--refs must be 1 to 15");
  if (o.long_term && o.refs < 2) usage("--long-term needs --refs 2 or more");
  if (o.width < 48 || o.height < 48 || o.width % 16 || o.height % 16) usage("--size must be whole macroblocks, at least 48");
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
