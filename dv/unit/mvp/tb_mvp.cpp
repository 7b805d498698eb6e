#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vhv_mvp_tb.h"
#include "hv_descriptor.h"
#include "hv_driver.h"
#include "hv_model.h"
#include "hv_syntax.h"
#include "verilated.h"

using namespace hv;

namespace {

// widths of the hv_pkg records
constexpr int kMbSynBits = 1273;
constexpr int kMotUpBits = 3 + 6 * 512;
constexpr int kStoreBits = 2048;
constexpr int kMotBits = 512;
constexpr int kMotionBits = 16 + 16 + 16 * 2 * 34;
constexpr int kPredBits = 146;
constexpr int kFetchBits = 52;
constexpr int kSlots = 4;

std::mt19937_64 rng;
int rand_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }

int failures = 0;
long checks = 0;

void fail(const char* fmt, ...) __attribute__((format(printf, 1, 2)));
void fail(const char* fmt, ...) {
  if (failures < 30) {
    va_list args;
    va_start(args, fmt);
    std::fprintf(stderr, "FAIL: ");
    std::vfprintf(stderr, fmt, args);
    std::fprintf(stderr, "\n");
    va_end(args);
  }
  failures++;
}

// a packed record built from its fields in declaration order, most significant first
struct Bits {
  std::vector<uint8_t> bits;
  std::vector<std::pair<std::string, int>> fields;
  void put(uint64_t value, int width, const std::string& name) {
    for (int i = width - 1; i >= 0; --i) bits.push_back((value >> i) & 1);
    fields.push_back({name, width});
  }
  int size() const { return (int)bits.size(); }
  // bit i counted from the least significant end
  bool bit(int i) const { return bits[bits.size() - 1 - i]; }
  template <typename Word>
  void store(Word* words, int word_count) const {
    for (int w = 0; w < word_count; ++w) words[w] = 0;
    for (int i = 0; i < size(); ++i)
      if (bit(i)) words[i / 32] |= (Word)1 << (i % 32);
  }
  uint64_t to_u64() const {
    uint64_t v = 0;
    for (int i = 0; i < size(); ++i)
      if (bit(i)) v |= 1ull << i;
    return v;
  }
  // fields whose bits differ from a value read back from the design
  std::string diff(const std::vector<uint8_t>& other) const {
    std::string out;
    int pos = 0;
    for (auto& f : fields) {
      uint64_t a = 0, b = 0;
      bool differ = false;
      for (int k = 0; k < f.second; ++k) {
        differ |= bits[pos + k] != other[pos + k];
        if (f.second <= 64) {
          a = (a << 1) | bits[pos + k];
          b = (b << 1) | other[pos + k];
        }
      }
      if (differ && out.size() < 600) {
        char buf[160];
        snprintf(buf, sizeof buf, " %s exp %llx got %llx;", f.first.c_str(), (unsigned long long)a,
                 (unsigned long long)b);
        out += buf;
      }
      pos += f.second;
    }
    return out;
  }
};

template <typename Word>
std::vector<uint8_t> read_bits(const Word* words, int width) {
  std::vector<uint8_t> out(width);
  for (int i = 0; i < width; ++i) out[width - 1 - i] = (words[i / 32] >> (i % 32)) & 1;
  return out;
}

std::vector<uint8_t> read_u64(uint64_t v, int width) {
  std::vector<uint8_t> out(width);
  for (int i = 0; i < width; ++i) out[width - 1 - i] = (v >> i) & 1;
  return out;
}

const int kBlkX[16] = {0, 4, 0, 4, 8, 12, 8, 12, 0, 4, 0, 4, 8, 12, 8, 12};
const int kBlkY[16] = {0, 0, 4, 4, 0, 0, 4, 4, 8, 8, 12, 12, 8, 8, 12, 12};
int blk_index(int x, int y) { return 8 * (y / 8) + 4 * (x / 8) + 2 * ((y % 8) / 4) + ((x % 8) / 4); }
int clip3(int lo, int hi, int v) { return v < lo ? lo : v > hi ? hi : v; }
bool is_inter(int kind) { return kind == MB_P || kind == MB_B || kind == MB_P_SKIP || kind == MB_B_SKIP; }

// records of the design's inputs

// The parse stage marks every macroblock of a field picture as a field macroblock. In an MBAFF
// frame mb_y is twice the pair row plus the bottom bit.
void put_info(Bits& b, const MbRecord& m, int slot, bool field_pic, bool mbaff) {
  b.put(m.mb_x, 9, "mb_x");
  b.put(m.mb_y, 9, "mb_y");
  b.put(mbaff && (m.mb_y & 1), 1, "bottom");
  b.put(m.field || field_pic, 1, "field");
  b.put(slot, 2, "slot");
  b.put(m.slice_num & 0x1ffff, 17, "slice_num");
  b.put(m.first_in_slice, 1, "first_in_slice");
  b.put(m.last_in_slice, 1, "last_in_slice");
  b.put(m.last_in_pic, 1, "last_in_pic");
  b.put(m.kind, 4, "kind");
  b.put(m.transform_8x8, 1, "transform_8x8");
  b.put(0, 1, "dct_field");
  b.put(0, 2, "i16_mode");
  for (int i = 15; i >= 0; --i) b.put(0, 4, "intra_modes");
  b.put(0, 2, "chroma_mode");
  b.put(m.cbp, 6, "cbp");
  b.put(m.qp_y, 6, "qp_y");
  b.put(m.luma_nz, 16, "luma_nz");
  b.put(0, 1, "luma_dc_nz");
  b.put(0, 2, "chroma_dc_nz");
  b.put(0, 4, "cb_ac_nz");
  b.put(0, 4, "cr_ac_nz");
  b.put(0, 10, "deblock");
}

// sub_type of a macroblock that is not split carries each partition's lists as a B sub type
Bits pack_mb(const MbRecord& m, int slot, bool field_pic = false, bool mbaff = false) {
  Bits b;
  put_info(b, m, slot, field_pic, mbaff);
  b.put(m.coef_sent, 27, "coef_sent");
  int part = is_inter(m.kind) ? m.partition : 0;
  b.put(part, 2, "partition");
  int sub[4] = {0, 0, 0, 0};
  if (m.kind == MB_P || m.kind == MB_B) {
    if (m.partition == 3) {
      for (int q = 0; q < 4; ++q) sub[q] = m.sub_mb_type[q];
    } else if (m.kind == MB_B) {
      for (int i = 0; i < (m.partition == 0 ? 1 : 2); ++i) {
        int q = m.partition == 1 ? 2 * i : i;
        sub[i] = (m.ref_idx[0][q] >= 0 ? 1 : 0) + (m.ref_idx[1][q] >= 0 ? 2 : 0);
      }
    }
  }
  for (int q = 3; q >= 0; --q) b.put(sub[q], 4, "sub_type");
  for (int l = 0; l < 2; ++l)
    for (int q = 3; q >= 0; --q) b.put(is_inter(m.kind) && m.ref_idx[l][q] > 0 ? m.ref_idx[l][q] : 0, 5, "ref_idx");
  for (int l = 0; l < 2; ++l)
    for (int k = 15; k >= 0; --k)
      for (int c = 1; c >= 0; --c) b.put((uint16_t)(is_inter(m.kind) ? m.mvd[l][k][c] : 0), 16, "mvd");
  return b;
}

void put_mot(Bits& b, const MbRecord* m, bool field_pic = false, bool mbaff = false) {
  b.put(0, kMotBits - 327, "reserved");
  if (!m) {
    b.put(0, 4 + 17 + 2 + 8 * 38, "absent");
    return;
  }
  b.put(m->kind, 4, "kind");
  b.put(m->slice_num & 0x1ffff, 17, "slice_num");
  b.put(m->field || field_pic, 1, "field");
  b.put(mbaff && (m->mb_y & 1), 1, "bottom");
  bool inter = is_inter(m->kind);
  for (int col = 3; col >= 0; --col)
    for (int l = 1; l >= 0; --l) {
      int blk = blk_index(4 * col, 12);
      int q = blk / 4;
      bool used = inter && m->ref_idx[l][q] >= 0;
      b.put(used, 1, "used");
      b.put(used ? m->ref_idx[l][q] : 0, 5, "ref_idx");
      b.put((uint16_t)(used ? m->mv[l][blk][0] : 0), 16, "mv_x");
      b.put((uint16_t)(used ? m->mv[l][blk][1] : 0), 16, "mv_y");
    }
}

// motion store entry of the layout, with the reference indices at bytes 140 to 147
Bits pack_store(const MbMotion& m, bool field_pic = false) {
  Bits b;
  b.put(0, 2048 - 148 * 8, "reserved");
  for (int l = 1; l >= 0; --l)
    for (int q = 3; q >= 0; --q) b.put(m.intra || m.ref_idx[l][q] < 0 ? 0xff : m.ref_idx[l][q], 8, "ref_idx");
  b.put(0, 24, "spare");
  b.put((m.intra ? 1 : 0) | (m.field ? 2 : 0) | (field_pic ? 4 : 0), 8, "flags");
  for (int l = 1; l >= 0; --l)
    for (int q = 3; q >= 0; --q) b.put(m.ref[l][q], 8, "ref_pic");
  for (int l = 1; l >= 0; --l)
    for (int k = 15; k >= 0; --k)
      for (int c = 1; c >= 0; --c) b.put((uint16_t)m.mv[l][k][c], 16, "mv");
  return b;
}

// a field macroblock of an MBAFF frame names field r % 2 (relative to its own parity) of entry r / 2
MbMotion store_of(const MbRecord& mb, const JobSlice* s, bool field_pic = false, bool mbaff = false) {
  MbMotion m;
  m.field = mb.field || field_pic;
  const bool field_mb = mbaff && mb.field;
  m.intra = !is_inter(mb.kind);
  if (m.intra) return m;
  for (int l = 0; l < 2; ++l) {
    for (int b = 0; b < 16; ++b) {
      m.mv[l][b][0] = (int16_t)mb.mv[l][b][0];
      m.mv[l][b][1] = (int16_t)mb.mv[l][b][1];
    }
    for (int q = 0; q < 4; ++q) {
      int r = mb.ref_idx[l][q];
      m.ref_idx[l][q] = (int8_t)r;
      if (r < 0 || !s) continue;
      const RefEntry& e = s->ref_list[l][field_mb ? r >> 1 : r];
      bool bottom = field_mb ? ((r & 1) ^ (mb.mb_y & 1)) != 0 : e.parity == 2;
      m.ref[l][q] = (uint8_t)((e.dpb & 31) | (bottom << 5) | (e.long_term << 6) | 0x80);
    }
  }
  return m;
}

// The loop filter compares references by ref_pic alone. In a field picture or a field
// macroblock of an MBAFF frame the model names a field as DPB index plus parity in bits 6:5,
// which the record carries as the DPB index followed by the bottom bit. Frames leave it clear.
int loop_filter_ref(int ref_pic, bool field) {
  const bool bottom = field && ((ref_pic >> 5) & 3) == 2;
  return ((ref_pic & 31) << 1) | (bottom ? 1 : 0);
}

Bits pack_motion(const MbRecord& m, bool field_pic = false, bool mbaff = false) {
  Bits b;
  bool inter = is_inter(m.kind);
  field_pic = field_pic || (mbaff && m.field);
  for (int l = 0; l < 2; ++l)
    for (int k = 15; k >= 0; --k) b.put(inter && m.ref_pic[l][k] >= 0, 1, l ? "valid_l1" : "valid_l0");
  for (int k = 15; k >= 0; --k)
    for (int l = 1; l >= 0; --l) {
      bool used = inter && m.ref_pic[l][k] >= 0;
      b.put(used ? loop_filter_ref(m.ref_pic[l][k], field_pic) : 0, 6, "ref_pic");
      b.put(used ? m.mv[l][k][0] & 0x3fff : 0, 14, "mv_x");
      b.put(used ? m.mv[l][k][1] & 0x3fff : 0, 14, "mv_y");
    }
  return b;
}

struct Weights {
  bool weighted = false;
  int luma_log_wd = 0, chroma_log_wd = 0;
  int w[3][2] = {}, o[3][2] = {};
};

// phases per list, list 1 in the upper bits and zero for an unused list
// chroma_dy moves the chroma vector of each list between fields of opposite parity
Bits pack_pred(int bx, int by, int size, const int* mv0, const int* mv1, bool use0, bool use1, const Weights& wt,
               bool last, const int* chroma_dy = nullptr) {
  Bits b;
  b.put(bx, 2, "blk_x");
  b.put(by, 2, "blk_y");
  b.put(size, 5, "width");
  b.put(size, 5, "height");
  const int* mv[2] = {mv0, mv1};
  const bool use[2] = {use0, use1};
  const char* list_names[2] = {"[0]", "[1]"};
  const struct {
    const char* name;
    int axis, mask, width;
  } phases[4] = {{"frac_x", 0, 3, 2}, {"frac_y", 1, 3, 2}, {"chroma_frac_x", 0, 7, 3}, {"chroma_frac_y", 1, 7, 3}};
  for (auto& p : phases)
    for (int l = 1; l >= 0; --l) {
      int dy = chroma_dy && p.width == 3 && p.axis == 1 ? chroma_dy[l] : 0;
      b.put(use[l] ? (mv[l][p.axis] + dy) & p.mask : 0, p.width, std::string(p.name) + list_names[l]);
    }
  b.put(use0, 1, "use_l0");
  b.put(use1, 1, "use_l1");
  b.put(wt.weighted, 1, "weighted");
  b.put(wt.luma_log_wd, 3, "luma_log_wd");
  b.put(wt.chroma_log_wd, 3, "chroma_log_wd");
  const char* planes[3] = {"luma", "cb", "cr"};
  for (int p = 0; p < 3; ++p) {
    std::string n = planes[p];
    b.put(wt.w[p][0] & 0x1ff, 9, n + ".weight_l0");
    b.put(wt.w[p][1] & 0x1ff, 9, n + ".weight_l1");
    b.put(wt.o[p][0] & 0xff, 8, n + ".offset_l0");
    b.put(wt.o[p][1] & 0xff, 8, n + ".offset_l1");
  }
  b.put(last, 1, "last_in_mb");
  return b;
}

Bits pack_fetch(int dpb, int plane, int x, int y, int w, int h, bool last, bool field = false, bool bottom = false) {
  Bits b;
  b.put(dpb, 5, "dpb");
  b.put(plane, 2, "plane");
  b.put(field, 1, "field");
  b.put(field && bottom, 1, "bottom_field");
  b.put((uint16_t)x, 16, "x");
  b.put((uint16_t)y, 16, "y");
  b.put(w, 5, "width");
  b.put(h, 5, "height");
  b.put(last, 1, "last_in_mb");
  return b;
}

// everything the design is given and must produce for one macroblock
struct MbCase {
  int addr = 0, mb_x = 0, mb_y = 0, kind = 0, slot = 0;
  Bits mb, up, col;
  bool need_col = false;
  Bits mot_wr, store, motion;
  std::vector<Bits> preds, fetches;
};

// a picture start waits for the design to drain, a slice table for its slot to empty
struct Step {
  enum Kind { PIC, SLICE, MB } kind = MB;
  // picture
  bool mono = false, weighted_pred = false, inference = false, conceal_copy = false, jpeg = false;
  int structure = PIC_FRAME;
  bool col_valid = false;
  int field_poc_delta = 0;
  int conceal_dpb = 0;
  int bipred_idc = 0, poc = 0;
  // slice
  int slot = 0;
  bool b_slice = false, spatial = false;
  std::vector<uint8_t> table;
  // macroblock
  int mb = -1;
};

struct Coverage {
  std::map<std::string, long> bins;
  void hit(const std::string& s) { bins[s]++; }
};
Coverage coverage;

// prediction commands and fetches of a macroblock, from the model's motion
void expect_commands(const PictureJob& job, const JobSlice& s, const MbRecord& mb, MbCase& c) {
  auto same = [&](int a, int b) {
    for (int l = 0; l < 2; ++l) {
      if (mb.ref_idx[l][a / 4] != mb.ref_idx[l][b / 4]) return false;
      if (mb.mv[l][a][0] != mb.mv[l][b][0] || mb.mv[l][a][1] != mb.mv[l][b][1]) return false;
    }
    return true;
  };
  struct Cmd {
    int x, y, size;
  };
  std::vector<Cmd> cmds;
  bool whole = true;
  for (int b = 1; b < 16; ++b) whole = whole && same(0, b);
  if (whole) {
    cmds.push_back({0, 0, 16});
  } else {
    for (int q = 0; q < 4; ++q) {
      int qx = (q % 2) * 8, qy = (q / 2) * 8;
      if (same(4 * q, 4 * q + 1) && same(4 * q, 4 * q + 2) && same(4 * q, 4 * q + 3)) {
        cmds.push_back({qx, qy, 8});
      } else {
        for (int k = 0; k < 4; ++k) cmds.push_back({qx + (k % 2) * 4, qy + (k / 2) * 4, 4});
      }
    }
  }
  coverage.hit(whole ? "cmd_16x16" : cmds.size() == 4 ? "cmd_8x8" : "cmd_mixed");
  const bool mono = job.chroma == 0;
  // a field macroblock of an MBAFF frame names field r % 2, relative to its parity, of entry r / 2
  const bool field_mb = job.mbaff() && mb.field;
  const int parity = mb.mb_y & 1;
  auto entry = [&](int l, int r) -> const RefEntry& { return s.ref_list[l][field_mb ? r >> 1 : r]; };
  auto ref_bottom = [&](int l, int r) {
    return field_mb ? ((r & 1) ^ parity) != 0 : entry(l, r).parity == 2;
  };
  auto ref_poc = [&](int l, int r) {
    const RefEntry& e = entry(l, r);
    if (!field_mb) return e.poc;
    return ref_bottom(l, r) ? e.poc_bottom : e.poc_top;
  };
  const int cur_poc = !field_mb ? job.poc : parity ? job.poc_bottom : job.poc_top;
  for (size_t i = 0; i < cmds.size(); ++i) {
    const Cmd& cmd = cmds[i];
    bool last = i + 1 == cmds.size();
    int b = blk_index(cmd.x, cmd.y), q = b / 4;
    int ref[2] = {mb.ref_idx[0][q], mb.ref_idx[1][q]};
    bool use[2] = {ref[0] >= 0, ref[1] >= 0};
    for (int l = 0; l < 2; ++l)
      if (use[l] && entry(l, ref[l]).long_term) coverage.hit("long_term_used");
    if (use[0] && use[1]) {
      bool split = (mb.mv[0][b][0] & 7) != (mb.mv[1][b][0] & 7) || (mb.mv[0][b][1] & 7) != (mb.mv[1][b][1] & 7);
      coverage.hit(split ? "bi_phase_split" : "bi_phase_same");
    }

    Weights wt;
    if (s.explicit_weights) {
      wt.weighted = true;
      wt.luma_log_wd = s.luma_log2_weight_denom;
      wt.chroma_log_wd = s.chroma_log2_weight_denom;
      for (int l = 0; l < 2; ++l) {
        if (!use[l]) continue;
        const WeightEntry& e = s.weights[l][field_mb ? ref[l] >> 1 : ref[l]];
        wt.w[0][l] = e.luma_weight;
        wt.o[0][l] = e.luma_offset;
        for (int p = 1; p < 3; ++p) {
          wt.w[p][l] = e.chroma_weight[p - 1];
          wt.o[p][l] = e.chroma_offset[p - 1];
        }
      }
      coverage.hit(s.slice_type == SLICE_B ? "weights_explicit_b" : "weights_explicit_p");
    } else if (s.slice_type == SLICE_B && job.weighted_bipred_idc == 2 && use[0] && use[1]) {
      const RefEntry& pic0 = entry(0, ref[0]);
      const RefEntry& pic1 = entry(1, ref[1]);
      int w0 = 32, w1 = 32;
      int td = clip3(-128, 127, ref_poc(1, ref[1]) - ref_poc(0, ref[0]));
      bool fallback = true;
      if (td != 0 && !pic0.long_term && !pic1.long_term) {
        int tb = clip3(-128, 127, cur_poc - ref_poc(0, ref[0]));
        int tx = (16384 + std::abs(td / 2)) / td;
        int dsf = clip3(-1024, 1023, (tb * tx + 32) >> 6);
        if ((dsf >> 2) >= -64 && (dsf >> 2) <= 128) {
          w0 = 64 - (dsf >> 2);
          w1 = dsf >> 2;
          fallback = false;
        }
      }
      coverage.hit(fallback ? "weights_implicit_fallback" : "weights_implicit");
      if (field_mb) coverage.hit("mbaff_implicit_field");
      wt.weighted = true;
      wt.luma_log_wd = wt.chroma_log_wd = 5;
      for (int p = 0; p < 3; ++p) {
        wt.w[p][0] = w0;
        wt.w[p][1] = w1;
      }
    } else {
      coverage.hit("weights_default");
    }
    // chroma offset between fields of opposite parity, clause 8.4.1.4
    const bool field_pic = job.field() || field_mb;
    const bool cur_bottom = field_mb ? parity != 0 : job.bottom();
    int chroma_dy[2] = {0, 0};
    for (int l = 0; l < 2; ++l)
      if (use[l] && field_pic && ref_bottom(l, ref[l]) != cur_bottom) {
        chroma_dy[l] = cur_bottom ? 2 : -2;
        coverage.hit(std::string(field_mb ? "mbaff_" : "") + (cur_bottom ? "field_chroma_up" : "field_chroma_down"));
      }
    c.preds.push_back(
        pack_pred(cmd.x / 4, cmd.y / 4, cmd.size, mb.mv[0][b], mb.mv[1][b], use[0], use[1], wt, last, chroma_dy));

    // fetch rectangles with the margin rule
    std::vector<Bits> f;
    for (int l = 0; l < 2; ++l) {
      if (!use[l]) continue;
      int dpb = entry(l, ref[l]).dpb;
      bool bottom = ref_bottom(l, ref[l]);
      int mvx = mb.mv[l][b][0], mvy = mb.mv[l][b][1];
      int x0 = mb.mb_x * 16 + cmd.x, y0 = (field_mb ? (mb.mb_y & ~1) * 8 : mb.mb_y * 16) + cmd.y;
      int fx = mvx & 3, fy = mvy & 3;
      f.push_back(pack_fetch(dpb, 0, x0 + (mvx >> 2) - (fx ? 2 : 0), y0 + (mvy >> 2) - (fy ? 2 : 0),
                             cmd.size + (fx ? 5 : 0), cmd.size + (fy ? 5 : 0), false, field_pic, bottom));
      if (!mono) {
        int cmvy = mvy + chroma_dy[l];
        int cfx = mvx & 7, cfy = cmvy & 7;
        f.push_back(pack_fetch(dpb, 1, x0 / 2 + (mvx >> 3), y0 / 2 + (cmvy >> 3), cmd.size / 2 + (cfx ? 1 : 0),
                               cmd.size / 2 + (cfy ? 1 : 0), false, field_pic, bottom));
      }
      if (field_pic)
        coverage.hit(std::string(field_mb ? "mbaff_" : "") + (bottom == cur_bottom ? "field_ref_same" : "field_ref_opposite"));
    }
    if (last) {
      Bits& t = f.back();
      t.bits.back() = 1;
    }
    for (auto& x : f) c.fetches.push_back(x);
  }
}

// a concealed macroblock copied with a zero vector from the concealment reference
void expect_copy(const PictureJob& job, const MbRecord& m, MbCase& c) {
  int zero[2] = {0, 0};
  Weights wt;
  c.preds.push_back(pack_pred(0, 0, 16, zero, zero, true, false, wt, true));
  c.fetches.push_back(pack_fetch(job.conceal_ref_dpb, 0, m.mb_x * 16, m.mb_y * 16, 16, 16, job.chroma == 0, job.field(),
                                 job.bottom()));
  if (job.chroma != 0)
    c.fetches.push_back(
        pack_fetch(job.conceal_ref_dpb, 1, m.mb_x * 8, m.mb_y * 8, 8, 8, true, job.field(), job.bottom()));
  coverage.hit(job.field() ? "conceal_copy_field" : "conceal_copy");
}

// The record that hv_nbr_col hands over for macroblock (x, y). Progressive streams read the
// macroblock's own entry. Interlaced streams read both entries of the frame macroblock pair
// and keep one, or combine them where frame and field pictures meet. A field picture decides
// by the entry of the parity of RefPicList1[0]. It keeps that entry when field pictures wrote
// the store (field_pics) and takes the entry of its own parity over a field pair of an MBAFF
// frame. Over a frame pair it takes the top half of the pair's upper entry and the bottom
// half of its lower entry. A frame picture over a field pair takes the half (y mod 2) of each
// entry, the upper entry's as the top half. kept_field_pic tells whether the record is an
// entry of a field picture, whose byte 136 [2] hv_nbr passes on.
MbMotion motion_half(const MbMotion& m) {
  if (!m.intra) return m;
  MbMotion blank;
  blank.field = m.field;
  return blank;
}

MbMotion colocated_record(const PictureJob& job, const std::vector<MbMotion>& store, int x, int y, bool col_bottom,
                          bool field_pics, bool& kept_field_pic) {
  const int W = job.width_mbs;
  kept_field_pic = false;
  if (!job.interlaced) return store[y * W + x];
  const int pair_row = job.field() ? y : y / 2;
  const MbMotion& upper = store[2 * pair_row * W + x];
  const MbMotion& lower = store[(2 * pair_row + 1) * W + x];
  const MbMotion& named = job.field() && col_bottom ? lower : upper;
  if (job.field() && named.field && field_pics) {
    coverage.hit("col_field_field");
    kept_field_pic = true;
    return named;
  }
  if (job.field() && named.field) {
    coverage.hit(col_bottom == job.bottom() ? "col_field_pair_same" : "col_field_pair_other");
    return job.bottom() ? lower : upper;
  }
  if (!job.field() && !upper.field) {
    if (job.interlaced) coverage.hit("col_frame_frame");
    return (y & 1) ? lower : upper;
  }
  coverage.hit(job.field() ? "col_field_over_frame" : "col_frame_over_field");
  MbMotion halves[2] = {motion_half(upper), motion_half(lower)};
  MbMotion out;
  out.intra = upper.intra && lower.intra;
  out.field = upper.field;
  for (int row = 0; row < 2; ++row) {
    const MbMotion& from = halves[row];
    const int from_row = job.field() ? row : (y & 1);
    for (int l = 0; l < 2; ++l)
      for (int qx = 0; qx < 2; ++qx) {
        int q = 2 * row + qx, fq = 2 * from_row + qx;
        out.ref_idx[l][q] = from.ref_idx[l][fq];
        out.ref[l][q] = from.ref[l][fq];
        for (int k = 0; k < 4; ++k)
          for (int c = 0; c < 2; ++c) out.mv[l][4 * q + k][c] = from.mv[l][4 * fq + k][c];
      }
  }
  return out;
}

// a stream decoded by the model, turned into steps and macroblock cases
struct Stream {
  std::vector<Step> steps;
  std::vector<MbCase> mbs;
  int pictures = 0, mbaff_pictures = 0;
  // DPB buffers whose motion store the last reference picture wrote as a field picture
  bool field_motion[17] = {};
};

void add_picture(Stream& st, const PictureJob& job, const std::vector<MbRecord>& recs, H264Model& model) {
  bool inter = false;
  for (auto& s : job.slices) inter |= s.slice_type != SLICE_I;
  if (!inter) return;
  ++st.pictures;
  const bool field_pic = job.field();
  const bool mbaff = job.mbaff();
  if (mbaff) ++st.mbaff_pictures;
  const int W = job.width_mbs;
  // D_COLOC names RefPicList1[0] of the B slices, and hv_nbr then reads a record for every
  // macroblock of the picture, whatever its slice type
  const RefEntry* col_ref = nullptr;
  for (auto& s : job.slices)
    if (s.slice_type == SLICE_B && s.ref_list[1][0].valid && !col_ref) col_ref = &s.ref_list[1][0];
  bool p_slice = false, b_slice = false;
  for (auto& s : job.slices) {
    p_slice |= s.slice_type == SLICE_P;
    b_slice |= s.slice_type == SLICE_B;
  }
  if (p_slice && b_slice) coverage.hit("mixed_p_b");
  Step pic;
  pic.kind = Step::PIC;
  pic.mono = job.chroma == 0;
  pic.weighted_pred = job.weighted_pred;
  pic.bipred_idc = job.weighted_bipred_idc;
  pic.inference = job.direct_8x8_inference;
  pic.poc = job.poc;
  pic.conceal_copy = job.conceal_ref_valid;
  pic.conceal_dpb = job.conceal_ref_dpb;
  pic.structure = job.structure;
  pic.col_valid = col_ref != nullptr;
  pic.field_poc_delta = job.interlaced && !field_pic ? job.poc_bottom - job.poc_top : 0;
  st.steps.push_back(pic);
  coverage.hit(job.direct_8x8_inference ? "inference_on" : "inference_off");
  if (mbaff) coverage.hit("mbaff_frame");
  else if (field_pic) coverage.hit(job.bottom() ? "field_bottom" : "field_top");
  else if (job.interlaced) coverage.hit("interlaced_frame");
  coverage.hit(job.chroma == 0 ? "mono" : "chroma_420");

  int slot_next = 0, cur_slice = -2, cur_slot = 0;
  const JobSlice* cur = nullptr;
  for (size_t a = 0; a < recs.size(); ++a) {
    const MbRecord& m = recs[a];
    if (m.slice_num != cur_slice) {
      const JobSlice* found = nullptr;
      for (auto& s : job.slices)
        if (s.slice_num == m.slice_num) found = &s;
      if (found && found != cur) {
        cur = found;
        cur_slot = slot_next;
        slot_next = (slot_next + 1) % kSlots;
        Step sl;
        sl.kind = Step::SLICE;
        sl.slot = cur_slot;
        sl.b_slice = cur->slice_type == SLICE_B;
        sl.spatial = cur->direct_spatial;
        sl.table = ref_table_bytes(job, *cur);
        st.steps.push_back(sl);
        int refs = std::max(cur->num_ref_l0_minus1 + 1, sl.b_slice ? cur->num_ref_l1_minus1 + 1 : 0);
        coverage.hit("refs_" + std::to_string(refs));
        for (int l = 0; l < 2; ++l)
          for (int i = 0; i < 32; ++i)
            if (cur->ref_list[l][i].valid && cur->ref_list[l][i].long_term) coverage.hit("long_term_entry");
      }
      cur_slice = m.slice_num;
    }
    MbCase c;
    c.addr = (int)a;
    c.mb_x = m.mb_x;
    c.mb_y = m.mb_y;
    c.kind = m.kind;
    c.slot = cur_slot;
    c.mb = pack_mb(m, cur_slot, field_pic, mbaff);
    // In MBAFF frames the bundle holds the pairs above, the plain records being their bottom
    // macroblocks, and both macroblocks of a pair get the same bundle.
    const int row = mbaff ? m.mb_y / 2 : m.mb_y;
    bool above = row > 0, right = row > 0 && m.mb_x < W - 1, left_up = row > 0 && m.mb_x > 0;
    c.up.put(above, 1, "above_avail");
    c.up.put(right, 1, "above_right_avail");
    c.up.put(left_up, 1, "above_left_avail");
    if (mbaff) {
      const int pair = (int)a / 2;
      const MbRecord* pairs[3] = {above ? &recs[2 * (pair - W)] : nullptr, right ? &recs[2 * (pair - W + 1)] : nullptr,
                                  left_up ? &recs[2 * (pair - W - 1)] : nullptr};
      for (auto* t : pairs) put_mot(c.up, t ? t + 1 : nullptr, false, true);
      for (auto* t : pairs) put_mot(c.up, t, false, true);
      if (is_inter(m.kind)) {
        coverage.hit(m.field ? "mbaff_field_mb" : "mbaff_frame_mb");
        if (m.mb_x > 0 && recs[2 * (pair - 1)].slice_num == m.slice_num && recs[2 * (pair - 1)].field != m.field)
          coverage.hit(m.field ? "mbaff_field_beside_frame" : "mbaff_frame_beside_field");
        if (above && pairs[0]->slice_num == m.slice_num && pairs[0]->field != m.field)
          coverage.hit(m.field ? "mbaff_field_below_frame" : "mbaff_frame_below_field");
      }
    } else {
      put_mot(c.up, above ? &recs[a - W] : nullptr, field_pic);
      put_mot(c.up, right ? &recs[a - W + 1] : nullptr, field_pic);
      put_mot(c.up, left_up ? &recs[a - W - 1] : nullptr, field_pic);
      for (int k = 0; k < 3; ++k) put_mot(c.up, nullptr);
    }
    c.need_col = col_ref != nullptr;
    if (c.need_col) {
      MbMotion colm;
      bool col_field_pic = false;
      const std::vector<MbMotion>& store = model.motion(col_ref->dpb);
      if (col_ref->valid && store.size() == (size_t)W * job.height_mbs) {
        // hv_nbr hands an MBAFF frame the entry at each macroblock's own position
        if (mbaff) {
          colm = store[m.mb_y * W + m.mb_x];
          col_field_pic = st.field_motion[col_ref->dpb];
          const MbMotion& upper = store[(m.mb_y & ~1) * W + m.mb_x];
          if (cur && cur->slice_type == SLICE_B && is_inter(m.kind))
            coverage.hit(upper.field == m.field ? "mbaff_col_same" : m.field ? "mbaff_col_field_over_frame"
                                                                           : "mbaff_col_frame_over_field");
        } else {
          colm = colocated_record(job, store, m.mb_x, m.mb_y, col_ref->parity == 2, st.field_motion[col_ref->dpb],
                                  col_field_pic);
        }
        coverage.hit(colm.intra ? "col_intra" : "col_inter");
      } else {
        coverage.hit("col_absent");
      }
      if (cur && cur->slice_type != SLICE_B) coverage.hit("col_dropped");
      c.col = pack_store(colm, col_field_pic);
    }
    put_mot(c.mot_wr, &m, field_pic, mbaff);
    c.store = pack_store(store_of(m, cur, field_pic, mbaff), field_pic);
    c.motion = pack_motion(m, field_pic, mbaff);
    if (is_inter(m.kind) && cur) {
      expect_commands(job, *cur, m, c);
      std::string shape;
      if (m.kind == MB_P_SKIP) shape = "p_skip";
      else if (m.kind == MB_B_SKIP) shape = cur->direct_spatial ? "b_skip_spatial" : "b_skip_temporal";
      else if (m.partition < 3) shape = std::string(m.kind == MB_B ? "b_" : "p_") + std::to_string(m.partition);
      else if (m.kind == MB_B && m.mb_type == 0) shape = cur->direct_spatial ? "b_direct16_spatial" : "b_direct16_temporal";
      else shape = std::string(m.kind == MB_B ? "b_8x8" : "p_8x8");
      coverage.hit(shape);
      if (mbaff && m.field && (m.kind == MB_B_SKIP || (m.kind == MB_B && m.mb_type == 0)))
        coverage.hit(cur->direct_spatial ? "mbaff_field_direct_spatial" : "mbaff_field_direct_temporal");
      if (mbaff && m.field && m.kind == MB_P_SKIP) coverage.hit("mbaff_field_p_skip");
      if (m.partition == 3 && m.kind != MB_B_SKIP && !(m.kind == MB_B && m.mb_type == 0))
        for (int q = 0; q < 4; ++q) coverage.hit(std::string(m.kind == MB_B ? "b_sub_" : "p_sub_") + std::to_string(m.sub_mb_type[q]));
    } else if (m.kind == MB_CONCEAL && job.conceal_ref_valid) {
      expect_copy(job, m, c);
    } else {
      coverage.hit("not_inter");
    }
    Step ms;
    ms.kind = Step::MB;
    ms.mb = (int)st.mbs.size();
    st.mbs.push_back(std::move(c));
    st.steps.push_back(ms);
  }
}

bool read_file(const char* path, std::vector<uint8_t>& out) {
  FILE* f = fopen(path, "rb");
  if (!f) return false;
  uint8_t buf[65536];
  size_t n;
  while ((n = fread(buf, 1, sizeof buf, f)) > 0) out.insert(out.end(), buf, buf + n);
  fclose(f);
  return true;
}

// A picture of P and B slices, which the writers do not produce, is spliced from a B picture
// and the P picture before it when neither has a slice that spans two macroblock rows and both
// have the same slice layout. Even rows come from the B picture and odd rows from the P
// picture, so every macroblock keeps the neighbours that the model derived it with. D_COLOC is
// the B picture's, and the P macroblocks take and drop their co-located records.
struct SavedPicture {
  bool valid = false;
  PictureJob job;
  std::vector<MbRecord> recs;
};

bool rows_apart(const PictureJob& job) {
  if (job.structure != PIC_FRAME || job.interlaced) return false;
  const int W = job.width_mbs, total = W * job.height_mbs;
  for (size_t k = 0; k < job.slices.size(); ++k) {
    int first = job.slices[k].first_mb;
    int end = k + 1 < job.slices.size() ? job.slices[k + 1].first_mb : total;
    if (end <= first || first / W != (end - 1) / W) return false;
  }
  return true;
}

bool all_of_type(const PictureJob& job, int type) {
  for (auto& s : job.slices)
    if (s.slice_type != type) return false;
  return !job.slices.empty();
}

void add_mixed_picture(Stream& st, const PictureJob& job, H264Model& model, SavedPicture& last_p) {
  if (all_of_type(job, SLICE_P) && rows_apart(job)) {
    last_p.valid = true;
    last_p.job = job;
    last_p.recs = model.records();
    return;
  }
  if (!last_p.valid || !all_of_type(job, SLICE_B) || !rows_apart(job)) return;
  const PictureJob& pjob = last_p.job;
  if (pjob.width_mbs != job.width_mbs || pjob.height_mbs != job.height_mbs ||
      pjob.slices.size() != job.slices.size())
    return;
  for (size_t k = 0; k < job.slices.size(); ++k)
    if (pjob.slices[k].first_mb != job.slices[k].first_mb || pjob.slices[k].slice_num != job.slices[k].slice_num)
      return;
  const int W = job.width_mbs;
  PictureJob mixed = job;
  std::vector<MbRecord> recs = model.records();
  for (size_t k = 0; k < job.slices.size(); ++k)
    if ((job.slices[k].first_mb / W) % 2) mixed.slices[k] = pjob.slices[k];
  for (size_t a = 0; a < recs.size(); ++a)
    if ((a / W) % 2) recs[a] = last_p.recs[a];
  add_picture(st, mixed, recs, model);
}

bool load_stream(const char* path, Stream& st) {
  std::vector<uint8_t> data;
  if (!read_file(path, data)) return false;
  const uint64_t base = 0x10000;
  SpanMem mem(data.data(), data.size(), base);
  std::vector<NalUnit> nals = split_annexb(data.data(), data.size(), base);
  H264Driver drv;
  H264Model model;
  model.options.inter_slices = true;
  SavedPicture last_p;
  auto process = [&]() {
    while (!drv.events.empty()) {
      DriverEvent ev = drv.events.front();
      drv.events.pop_front();
      if (ev.kind != DriverEvent::DECODE) continue;
      model.decode_picture(ev.job, mem);
      add_picture(st, ev.job, model.records(), model);
      add_mixed_picture(st, ev.job, model, last_p);
      if (ev.job.reference) st.field_motion[ev.job.target_dpb] = ev.job.field();
    }
  };
  for (const NalUnit& n : nals) {
    drv.push_nal(mem, n);
    process();
  }
  drv.flush();
  process();
  return true;
}

// simulation

std::unique_ptr<Vhv_mvp_tb> top;
uint64_t cycle = 0;

void tick() {
  top->clk = 0;
  top->eval();
  top->clk = 1;
  top->eval();
  ++cycle;
}

struct Port {
  std::deque<Bits> expect;
  const char* name;
  double ready_rate = 1.0;
};

struct Run {
  const Stream* st = nullptr;
  size_t step = 0;
  double stall = 0.0;
  // input queues of macroblock cases
  std::deque<int> mb_q, up_q, col_q;
  bool mb_on = false, up_on = false, col_on = false;
  Port mot_wr{{}, "mot_wr"}, store{{}, "store"}, motion{{}, "motion"}, pred{{}, "pred"}, fetch{{}, "fetch"};
  std::deque<int> mb_of_pred, mb_of_fetch, mb_of_rec;
  long mbs_done = 0;
  int table_word = 0;
  bool slice_sent = false;
};

void clear_inputs() {
  top->pic_start = 0;
  top->slice_valid = 0;
  top->ref_wr_valid = 0;
  top->mb_valid = 0;
  top->up_valid = 0;
  top->col_valid = 0;
  top->eng_clear = 0;
}

bool drained(const Run& r) {
  return r.mb_q.empty() && r.up_q.empty() && r.col_q.empty() && r.mot_wr.expect.empty() && r.store.expect.empty() &&
         r.motion.expect.empty() && r.pred.expect.empty() && r.fetch.expect.empty() && top->idle;
}

// a slot's table is rewritten once no macroblock of the slot is left in the design
bool slot_free(const Run& r, int slot) {
  for (int m : r.mb_of_rec)
    if (r.st->mbs[m].slot == slot) return false;
  return true;
}

void check_port(Port& p, const std::vector<uint8_t>& got, const MbCase* mb) {
  ++checks;
  if (p.expect.empty()) {
    fail("%s: unexpected output at cycle %llu", p.name, (unsigned long long)cycle);
    return;
  }
  const Bits& e = p.expect.front();
  if (e.bits != got)
    fail("%s: mismatch at cycle %llu, macroblock (%d,%d) kind %d:%s", p.name, (unsigned long long)cycle, mb ? mb->mb_x : -1,
         mb ? mb->mb_y : -1, mb ? mb->kind : -1, e.diff(got).c_str());
  p.expect.pop_front();
}

// runs a stream through the design with stalls, optional resets and clears
void run_stream(const Stream& st, double stall, int resets, int clears, long& error_pulses) {
  Run r;
  r.st = &st;
  r.stall = stall;
  double ready_rate = 1.0 - stall;
  size_t pic_start_step = 0;
  std::set<size_t> reset_at, clear_at;
  for (int i = 0; i < resets && !st.steps.empty(); ++i) reset_at.insert(rand_int(0, (int)st.steps.size() - 1));
  for (int i = 0; i < clears && !st.steps.empty(); ++i) clear_at.insert(rand_int(0, (int)st.steps.size() - 1));
  uint64_t idle_cycles = 0;

  while (r.step < st.steps.size() || !drained(r)) {
    clear_inputs();
    // restart the current picture after a reset or clear in mid-traffic
    bool do_reset = reset_at.count(r.step) && r.step > pic_start_step && !r.mb_q.empty() && chance(0.2);
    bool do_clear = !do_reset && clear_at.count(r.step) && r.step > pic_start_step && !r.mb_q.empty() && chance(0.2);
    if (do_reset || do_clear) {
      if (do_reset) {
        reset_at.erase(r.step);
        top->rst_n = 0;
        tick();
        tick();
        top->rst_n = 1;
        coverage.hit("reset_in_traffic");
      } else {
        clear_at.erase(r.step);
        top->eng_clear = 1;
        tick();
        top->eng_clear = 0;
        coverage.hit("clear_in_traffic");
      }
      r.mb_q.clear();
      r.up_q.clear();
      r.col_q.clear();
      r.mot_wr.expect.clear();
      r.store.expect.clear();
      r.motion.expect.clear();
      r.pred.expect.clear();
      r.fetch.expect.clear();
      r.mb_of_pred.clear();
      r.mb_of_fetch.clear();
      r.mb_of_rec.clear();
      r.table_word = 0;
      r.slice_sent = false;
      r.step = pic_start_step;
      tick();
      continue;
    }

    // next step
    if (r.step < st.steps.size()) {
      const Step& s = st.steps[r.step];
      if (s.kind == Step::MB) {
        if (r.mb_q.size() < 8) {
          const MbCase& c = st.mbs[s.mb];
          r.mb_q.push_back(s.mb);
          r.up_q.push_back(s.mb);
          if (c.need_col) r.col_q.push_back(s.mb);
          r.mot_wr.expect.push_back(c.mot_wr);
          r.store.expect.push_back(c.store);
          r.motion.expect.push_back(c.motion);
          r.mb_of_rec.push_back(s.mb);
          for (auto& p : c.preds) {
            r.pred.expect.push_back(p);
            r.mb_of_pred.push_back(s.mb);
          }
          for (auto& f : c.fetches) {
            r.fetch.expect.push_back(f);
            r.mb_of_fetch.push_back(s.mb);
          }
          ++r.step;
        }
      } else if (s.kind == Step::PIC && drained(r)) {
        pic_start_step = r.step;
        top->pic_start = 1;
        top->cfg_mono = s.mono;
        top->cfg_weighted_pred = s.weighted_pred;
        top->cfg_bipred_idc = s.bipred_idc;
        top->cfg_inference = s.inference;
        top->cfg_poc = (uint32_t)s.poc;
        top->cfg_conceal_copy = s.conceal_copy;
        top->cfg_jpeg = s.jpeg;
        top->cfg_conceal_dpb = s.conceal_dpb;
        top->cfg_structure = s.structure;
        top->cfg_col_valid = s.col_valid;
        top->cfg_field_poc_delta = (uint32_t)s.field_poc_delta;
        tick();
        ++r.step;
        continue;
      } else if (s.kind == Step::SLICE && slot_free(r, s.slot)) {
        // the table goes in word by word while macroblocks of other slots keep moving
        if (!r.slice_sent) {
          top->slice_valid = 1;
          top->slice_slot = s.slot;
          top->slice_b = s.b_slice;
          top->slice_spatial = s.spatial;
          r.slice_sent = true;
          coverage.hit(r.mb_of_rec.empty() ? "table_idle" : "table_in_traffic");
        }
        if (!chance(stall * 0.5)) {
          int w = r.table_word++;
          top->ref_wr_valid = 1;
          top->ref_wr_slot = s.slot;
          top->ref_wr_addr = w;
          top->ref_wr_data = s.table[4 * w] | (s.table[4 * w + 1] << 8) | (s.table[4 * w + 2] << 16) |
                             ((uint32_t)s.table[4 * w + 3] << 24);
        }
        if (r.table_word == 512) {
          r.table_word = 0;
          r.slice_sent = false;
          ++r.step;
        }
      }
    }

    // inputs, each raised independently and held until taken
    if (!r.mb_q.empty() && (r.mb_on || !chance(stall))) {
      r.mb_on = true;
      top->mb_valid = 1;
      st.mbs[r.mb_q.front()].mb.store(top->mb.data(), (kMbSynBits + 31) / 32);
    }
    if (!r.up_q.empty() && (r.up_on || !chance(stall))) {
      r.up_on = true;
      top->up_valid = 1;
      st.mbs[r.up_q.front()].up.store(top->up.data(), (kMotUpBits + 31) / 32);
    }
    if (!r.col_q.empty() && (r.col_on || !chance(stall))) {
      r.col_on = true;
      top->col_valid = 1;
      st.mbs[r.col_q.front()].col.store(top->col.data(), (kStoreBits + 31) / 32);
    }
    top->mot_wr_ready = chance(ready_rate);
    top->store_ready = chance(ready_rate);
    top->motion_ready = chance(ready_rate);
    top->cmd_ready = chance(ready_rate);
    top->fetch_ready = chance(ready_rate);
    top->clk = 0;
    top->eval();

    // sample the handshakes before the edge
    bool mb_take = top->mb_valid && top->mb_ready;
    bool up_take = top->up_valid && top->up_ready;
    bool col_take = top->col_valid && top->col_ready;
    const MbCase* rec_mb = r.mb_of_rec.empty() ? nullptr : &st.mbs[r.mb_of_rec.front()];
    const MbCase* pred_mb = r.mb_of_pred.empty() ? nullptr : &st.mbs[r.mb_of_pred.front()];
    const MbCase* fetch_mb = r.mb_of_fetch.empty() ? nullptr : &st.mbs[r.mb_of_fetch.front()];
    bool mot_wr_take = top->mot_wr_valid && top->mot_wr_ready;
    bool store_take = top->store_valid && top->store_ready;
    bool motion_take = top->motion_valid && top->motion_ready;
    bool pred_take = top->cmd_valid && top->cmd_ready;
    bool fetch_take = top->fetch_valid && top->fetch_ready;
    if (mot_wr_take) check_port(r.mot_wr, read_bits(top->mot_wr.data(), kMotBits), rec_mb);
    if (store_take) check_port(r.store, read_bits(top->store.data(), kStoreBits), rec_mb);
    if (motion_take) check_port(r.motion, read_bits(top->motion.data(), kMotionBits), rec_mb);
    if (pred_take) {
      check_port(r.pred, read_bits(top->cmd.data(), kPredBits), pred_mb);
      if (!r.mb_of_pred.empty()) r.mb_of_pred.pop_front();
    }
    if (fetch_take) {
      check_port(r.fetch, read_u64(top->fetch, kFetchBits), fetch_mb);
      if (!r.mb_of_fetch.empty()) r.mb_of_fetch.pop_front();
    }
    if (top->error) {
      ++error_pulses;
      if (rec_mb) fprintf(stderr, "error report for macroblock (%d,%d)\n", rec_mb->mb_x, rec_mb->mb_y);
    }
    // the three record ports drain at their own pace, the motion record marks a macroblock done
    if (motion_take && !r.mb_of_rec.empty()) {
      r.mb_of_rec.pop_front();
      ++r.mbs_done;
    }
    top->clk = 1;
    top->eval();
    ++cycle;
    if (mb_take) {
      r.mb_q.pop_front();
      r.mb_on = false;
    }
    if (up_take) {
      r.up_q.pop_front();
      r.up_on = false;
    }
    if (col_take) {
      r.col_q.pop_front();
      r.col_on = false;
    }
    if (mb_take && !up_take) fail("macroblock taken without its bundle at cycle %llu", (unsigned long long)cycle);

    bool progress = mb_take || mot_wr_take || store_take || motion_take || pred_take || fetch_take;
    idle_cycles = progress ? 0 : idle_cycles + 1;
    if (idle_cycles > 5000) {
      fail("no progress for 5000 cycles at step %zu of %zu (mb queue %zu, col queue %zu, idle %d)", r.step,
           st.steps.size(), r.mb_q.size(), r.col_q.size(), (int)top->idle);
      return;
    }
  }
}

// concealment copies around macroblocks whose vectors leave the 14-bit range of mb_motion_t
// A bottom field copies from the bottom field of the concealment reference and refers to a top
// field.
Stream directed_stream(int structure) {
  Stream st;
  PictureJob job;
  job.width_mbs = 4;
  job.height_mbs = structure == PIC_FRAME ? 1 : 2;
  job.chroma = 1;
  job.conceal_ref_valid = true;
  job.conceal_ref_dpb = 5;
  job.structure = structure;
  job.interlaced = structure != PIC_FRAME;
  const bool field_pic = job.field();
  JobSlice s;
  s.slice_type = SLICE_P;
  s.ref_list[0][0].valid = true;
  s.ref_list[0][0].dpb = 2;
  s.ref_list[0][0].poc = -2;
  s.ref_list[0][0].parity = field_pic ? 1 : 0;
  Step pic;
  pic.kind = Step::PIC;
  pic.conceal_copy = true;
  pic.conceal_dpb = 5;
  pic.structure = structure;
  st.steps.push_back(pic);
  Step sl;
  sl.kind = Step::SLICE;
  sl.table = ref_table_bytes(job, s);
  st.steps.push_back(sl);
  for (int x = 0; x < 4; ++x) {
    MbRecord m;
    m.mb_x = x;
    m.slice_num = 0;
    m.kind = (x == 1 || x == 3) ? MB_P : MB_CONCEAL;
    if (m.kind == MB_P) {
      // the left neighbour is concealed and nothing lies above, so the prediction is zero
      for (int q = 0; q < 4; ++q) {
        m.ref_idx[0][q] = 0;
        m.ref_idx[1][q] = -1;
      }
      for (int k = 0; k < 16; ++k) {
        m.mvd[0][k][0] = m.mv[0][k][0] = x == 1 ? 8200 : 3;
        m.mvd[0][k][1] = m.mv[0][k][1] = x == 1 ? 5 : -8300;
        m.ref_pic[0][k] = field_pic ? 2 | (1 << 5) : 2;
      }
    }
    MbCase c;
    c.mb_x = x;
    c.kind = m.kind;
    c.mb = pack_mb(m, 0, field_pic);
    c.up.put(0, 3, "avail");
    for (int k = 0; k < 6; ++k) put_mot(c.up, nullptr);
    put_mot(c.mot_wr, &m, field_pic);
    c.store = pack_store(store_of(m, &s, field_pic), field_pic);
    c.motion = pack_motion(m, field_pic);
    if (m.kind == MB_P)
      expect_commands(job, s, m, c);
    else
      expect_copy(job, m, c);
    Step ms;
    ms.kind = Step::MB;
    ms.mb = (int)st.mbs.size();
    st.mbs.push_back(std::move(c));
    st.steps.push_back(ms);
  }
  st.pictures = 1;
  return st;
}

// A JPEG picture of MCU records and concealed MCUs with conceal_ref_valid set: hv_mvp sends no
// fetch and no prediction command, and every record leaves as intra, because JPEG streams have
// no DPB buffers.
Stream jpeg_stream() {
  constexpr int kIntraDct = 9;  // mb_kind_e MB_INTRA_DCT
  Stream st;
  JobSlice s;
  s.slice_type = SLICE_P;
  PictureJob job;
  Step pic;
  pic.kind = Step::PIC;
  pic.jpeg = true;
  pic.conceal_copy = true;
  pic.conceal_dpb = 3;
  st.steps.push_back(pic);
  Step sl;
  sl.kind = Step::SLICE;
  sl.table = ref_table_bytes(job, s);
  st.steps.push_back(sl);
  for (int x = 0; x < 8; ++x) {
    MbRecord m;
    m.mb_x = x % 4;
    m.mb_y = x / 4;
    m.slice_num = x / 3;
    m.kind = (x % 3 == 1) ? MB_CONCEAL : kIntraDct;
    MbCase c;
    c.mb_x = m.mb_x;
    c.mb_y = m.mb_y;
    c.kind = m.kind;
    c.mb = pack_mb(m, 0, false);
    c.up.put(0, 3, "avail");
    for (int k = 0; k < 6; ++k) put_mot(c.up, nullptr);
    put_mot(c.mot_wr, &m, false);
    c.store = pack_store(store_of(m, &s, false));
    c.motion = pack_motion(m, false);
    Step ms;
    ms.kind = Step::MB;
    ms.mb = (int)st.mbs.size();
    st.mbs.push_back(std::move(c));
    st.steps.push_back(ms);
  }
  st.pictures = 1;
  return st;
}

// cycles per macroblock for one shape, every list bi-predicted, no stalls
struct PerfShape {
  const char* name;
  int partition;
  int sub;
  int kind;
  bool temporal;
};

double measure(const PerfShape& shape, int bipred_idc, int count) {
  top->rst_n = 0;
  clear_inputs();
  tick();
  tick();
  top->rst_n = 1;
  tick();
  top->pic_start = 1;
  top->cfg_mono = 0;
  top->cfg_weighted_pred = 0;
  top->cfg_bipred_idc = bipred_idc;
  top->cfg_inference = !shape.temporal;
  top->cfg_poc = 8;
  top->cfg_structure = PIC_FRAME;
  top->cfg_col_valid = 1;
  top->cfg_field_poc_delta = 0;
  tick();
  clear_inputs();
  top->slice_valid = 1;
  top->slice_slot = 0;
  top->slice_b = 1;
  top->slice_spatial = !shape.temporal;
  tick();
  clear_inputs();
  JobSlice s;
  s.slice_type = SLICE_B;
  for (int l = 0; l < 2; ++l)
    for (int i = 0; i < 2; ++i) {
      RefEntry& e = s.ref_list[l][i];
      e.valid = true;
      e.dpb = 1 + 2 * l + i;
      e.poc = l ? 16 + 2 * i : 4 - 2 * i;
    }
  PictureJob job;
  std::vector<uint8_t> table = ref_table_bytes(job, s);
  for (int w = 0; w < 512; ++w) {
    top->ref_wr_valid = 1;
    top->ref_wr_slot = 0;
    top->ref_wr_addr = w;
    top->ref_wr_data = table[4 * w] | (table[4 * w + 1] << 8) | (table[4 * w + 2] << 16) | ((uint32_t)table[4 * w + 3] << 24);
    tick();
  }
  clear_inputs();

  std::vector<Bits> mbs, ups, cols;
  for (int i = 0; i < count; ++i) {
    MbRecord m;
    m.mb_x = i % 64;
    m.mb_y = 1 + i / 64;
    m.slice_num = 0;
    m.kind = shape.kind;
    m.partition = shape.partition;
    for (int q = 0; q < 4; ++q) {
      m.sub_mb_type[q] = shape.sub;
      m.ref_idx[0][q] = 0;
      m.ref_idx[1][q] = 1;
    }
    for (int l = 0; l < 2; ++l)
      for (int k = 0; k < 16; ++k) {
        m.mvd[l][k][0] = rand_int(-40, 40) | 1;
        m.mvd[l][k][1] = rand_int(-40, 40) | 1;
      }
    mbs.push_back(pack_mb(m, 0));
    Bits up;
    up.put(0, 3, "avail");
    for (int k = 0; k < 6; ++k) put_mot(up, nullptr);
    ups.push_back(up);
    cols.push_back(pack_store(MbMotion()));
  }
  size_t sent = 0, done = 0;
  uint64_t start = 0, first_done = 0, last_done = 0;
  top->mot_wr_ready = top->store_ready = top->motion_ready = top->cmd_ready = top->fetch_ready = 1;
  for (uint64_t guard = 0; done < (size_t)count && guard < 1000000; ++guard) {
    top->mb_valid = top->up_valid = top->col_valid = sent < mbs.size();
    if (sent < mbs.size()) {
      mbs[sent].store(top->mb.data(), (kMbSynBits + 31) / 32);
      ups[sent].store(top->up.data(), (kMotUpBits + 31) / 32);
      cols[sent].store(top->col.data(), (kStoreBits + 31) / 32);
    }
    top->clk = 0;
    top->eval();
    bool take = top->mb_valid && top->mb_ready;
    bool out = top->motion_valid && top->motion_ready;
    if (take && sent == 0) start = cycle;
    top->clk = 1;
    top->eval();
    ++cycle;
    if (take) ++sent;
    if (out) {
      if (done == 0) first_done = cycle;
      last_done = cycle;
      ++done;
    }
  }
  if (done < (size_t)count) {
    fail("perf %s: %zu of %d macroblocks finished", shape.name, done, count);
    return 0;
  }
  double steady = double(last_done - first_done) / (count - 1);
  printf("cycles %s bipred_idc %d: first macroblock %llu, each further one %.1f\n", shape.name, bipred_idc,
         (unsigned long long)(first_done - start), steady);
  return steady;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  int seed = 1;
  double stall = 0.3;
  bool perf = false;
  bool require_coverage = false;
  std::vector<std::string> streams;
  for (int i = 1; i < argc; ++i) {
    std::string a = argv[i];
    if (a.rfind("+seed=", 0) == 0) seed = atoi(a.c_str() + 6);
    else if (a.rfind("+stall=", 0) == 0) stall = atof(a.c_str() + 7);
    else if (a == "+perf") perf = true;
    else if (a == "+coverage") require_coverage = true;
    else if (a[0] != '+') streams.push_back(a);
  }
  rng.seed(seed);
  top = std::make_unique<Vhv_mvp_tb>();
  top->rst_n = 0;
  clear_inputs();
  tick();
  tick();
  top->rst_n = 1;
  tick();

  if (perf) {
    PerfShape shapes[4] = {{"bi 16x16", 0, 3, MB_B, false},
                           {"bi 4 x 8x8", 3, 3, MB_B, false},
                           {"bi 16 x 4x4", 3, 12, MB_B, false},
                           {"B_Skip temporal 4x4", 3, 0, MB_B_SKIP, true}};
    double worst = 0;
    for (int idc = 0; idc < 3; idc += 2)
      for (auto& s : shapes) worst = std::max(worst, measure(s, idc, 32));
    if (worst > 300) fail("a bi-predicted macroblock takes %.1f cycles, above 300", worst);
    printf("%s perf, worst %.1f cycles\n", failures ? "FAIL" : "PASS", worst);
    top->final();
    top.reset();
    return failures ? 1 : 0;
  }

  if (streams.empty()) {
    fprintf(stderr, "no streams given\n");
    printf("FAIL no streams\n");
    return 1;
  }
  long error_pulses = 0, mbs = 0;
  int pictures = 0, mbaff_pictures = 0;
  {
    for (int structure : {PIC_FRAME, PIC_BOTTOM}) {
      Stream st = directed_stream(structure);
      size_t before = failures;
      run_stream(st, stall, 0, 0, error_pulses);
      if (error_pulses != 2)
        fail("directed: %ld error reports for two macroblocks out of the vector range", error_pulses);
      error_pulses = 0;
      printf("%s directed concealment and vector range, %s\n", (size_t)failures > before ? "FAIL" : "ok",
             structure == PIC_FRAME ? "frame" : "bottom field");
    }
  }
  {
    Stream st = jpeg_stream();
    size_t before = failures;
    run_stream(st, stall, 0, 0, error_pulses);
    printf("%s directed jpeg picture without fetches\n", (size_t)failures > before ? "FAIL" : "ok");
  }
  for (auto& path : streams) {
    Stream st;
    if (!load_stream(path.c_str(), st)) {
      fail("cannot read %s", path.c_str());
      continue;
    }
    size_t before = failures;
    run_stream(st, stall, 2, 2, error_pulses);
    pictures += st.pictures;
    mbaff_pictures += st.mbaff_pictures;
    mbs += st.mbs.size();
    printf("%s %s: %d inter pictures, %zu macroblocks\n", (size_t)failures > before ? "FAIL" : "ok", path.c_str(),
           st.pictures, st.mbs.size());
    if (failures > 200) break;
  }
  if (error_pulses) fail("error reported %ld times on streams without errors", error_pulses);
  for (auto& b : coverage.bins) printf("coverage %s %ld\n", b.first.c_str(), b.second);
  if (require_coverage) {
    std::vector<std::string> required = {
        "p_0", "p_1", "p_2", "p_8x8", "p_skip", "b_0", "b_1", "b_2", "b_8x8", "b_skip_spatial", "b_skip_temporal",
        "b_direct16_spatial", "b_direct16_temporal", "weights_default", "weights_explicit_p", "weights_explicit_b",
        "weights_implicit", "weights_implicit_fallback", "refs_1", "refs_16", "long_term_entry", "col_intra",
        "col_inter", "inference_on", "inference_off", "reset_in_traffic", "clear_in_traffic", "conceal_copy",
        "cmd_16x16", "cmd_8x8", "cmd_mixed", "table_in_traffic", "mono", "chroma_420", "long_term_used",
        "bi_phase_same", "bi_phase_split", "mixed_p_b", "col_dropped"};
    for (const char* bin : {"conceal_copy_field", "field_top", "field_bottom", "field_ref_same", "field_ref_opposite", "field_chroma_up",
                            "field_chroma_down", "interlaced_frame", "col_field_field", "col_frame_frame",
                            "col_field_over_frame", "col_frame_over_field"})
      required.push_back(bin);
    for (int t = 0; t < 13; ++t) required.push_back("b_sub_" + std::to_string(t));
    for (int t = 0; t < 4; ++t) required.push_back("p_sub_" + std::to_string(t));
    for (auto& r : required)
      if (!coverage.bins.count(r)) fail("coverage bin %s not hit", r.c_str());
  }
  printf("checked %ld outputs of %ld macroblocks in %d pictures (%d MBAFF frames), %llu cycles\n", checks, mbs,
         pictures, mbaff_pictures, (unsigned long long)cycle);
  printf("%s\n", failures ? "FAIL" : "PASS");
  top->final();
  top.reset();
  return failures ? 1 : 0;
}
