// The bit writer and the CAVLC code tables are those of the stream writer,
// which is compiled into this program with its own main renamed.
#define main hv_streamgen_main
#include "hv_streamgen.cpp"
#include "hv_syntax.h"
#undef main

namespace {

struct FieldOptions {
  uint64_t seed = 1;
  std::string out;
  int width = 176;
  int height = 128;
  int frames = 6;
  int refs = 2;
  std::string weights = "none";
  std::string direct = "random";
  bool bottom_first = false;
  int skip_pct = 20;
  int intra_pct = 10;
  int far_pct = 5;
  int mvd_max = 12;
  int deblock = -1;
  bool reorder = false;
  int frame_pct = 0;
  bool frames_only = false;
  bool mbaff = false;
  bool cabac = false;
  bool all_kinds = false;
  bool b_second_field = false;
  bool older_frame = false;
  bool b_fields_over_frames = false;
  int field_pct = 50;
  int intra_pair_pct = 0;
  int direct_pct = 0;
  std::string add_weights;
  // single fields after coded frame index, parity 1 top or 2 bottom
  struct Lone {
    int after = 0;
    int parity = 1;
    bool reference = true;
  };
  std::vector<Lone> lone_fields;
  bool colocated_tie = false;
};

[[noreturn]] void field_usage(const char* why) {
  fprintf(stderr,
          "error: %s\n"
          "usage: hv_fieldgen --out FILE [--seed N] [--size WxH] [--frames N] [--refs N]\n"
          "                   [--weights none|explicit|implicit] [--direct spatial|temporal|random]\n"
          "                   [--bottom-first] [--skip-pct P] [--intra-pct P] [--far-pct P] [--mvd-max N]\n"
          "                   [--deblock 0|1|2] [--reorder] [--frame-pct P] [--frames-only] [--mbaff] [--cabac]\n"
          "                   [--all-kinds] [--b-second-field [--older-frame]]\n"
          "                   [--b-fields-over-frames] [--field-pct P] [--intra-pair-pct P] [--direct-pct P]\n"
          "                   [--lone-field K:top|bottom[:nonref]]... [--colocated-tie]\n"
          "       hv_fieldgen --out FILE --add-weights IN [--seed N]\n",
          why);
  exit(2);
}

struct FieldMb {
  bool coded = false;
  bool field = false;
  uint8_t total_luma[16] = {};
  uint8_t total_chroma[2][4] = {};
};

const int kBlkX[16] = {0, 4, 0, 4, 8, 12, 8, 12, 0, 4, 0, 4, 8, 12, 8, 12};
const int kBlkY[16] = {0, 0, 4, 4, 0, 0, 4, 4, 8, 8, 12, 12, 8, 8, 12, 12};
int blk_at(int x, int y) { return 8 * (y / 8) + 4 * (x / 8) + 2 * ((y % 8) / 4) + ((x % 8) / 4); }

// CAVLC field pictures with random P and B macroblock syntax
class FieldWriter {
 public:
  explicit FieldWriter(const FieldOptions& o) : opt_(o), rng_(o.seed), w_(o.width / 16), h_(o.height / 16) {}
  std::vector<uint8_t> run();

 private:
  int rnd(int lo, int hi) { return lo + static_cast<int>(rng_() % static_cast<uint64_t>(hi - lo + 1)); }
  bool chance(int pct) { return rnd(0, 99) < pct; }

  void nal(std::vector<uint8_t>& out, int ref_idc, int type, const std::vector<uint8_t>& rbsp);
  std::vector<uint8_t> sps();
  std::vector<uint8_t> pps();
  std::vector<uint8_t> picture(int type, bool idr, int frame_num, int parity, int poc);
  void b_second_field(std::vector<uint8_t>& out);
  void lone_field(std::vector<uint8_t>& out, const FieldOptions::Lone& lone, int poc);
  void colocated_tie(std::vector<uint8_t>& out);
  void mark(int frame_num, int parity, bool second_field);
  bool marked(int frame_num, int parity) const;
  void unmark(int frame_num, int parity);
  int ref_frames() const;
  int ref_fields() const;
  void pred_weight_table(BitWriter& bw, int type);
  void write_mb(BitWriter& bw, int cur, int type, int& qp);
  void write_ref_idx(BitWriter& bw, int list);
  void write_mvd(BitWriter& bw);
  void write_residual(BitWriter& bw, int cur, int cbp, int& qp);
  void residual_block(BitWriter& bw, const std::vector<int>& levels, int nc);
  std::vector<int> random_levels(int count);
  int nc_of(int cur, int xN, int yN, bool chroma, int comp) const;
  int mbaff_locate(int cur, int xN, int yN, int max_w, int max_h, int& xW, int& yW) const;
  bool inferred_field(int top) const;
  void write_mbaff_data(BitWriter& bw, int type, int& qp);
  int nc_luma(int cur, int blk) const;
  int nc_chroma(int cur, int comp, int blk) const;

  FieldOptions opt_;
  std::mt19937_64 rng_;
  VlcTables vlc_;
  int w_, h_;
  std::vector<FieldMb> mbs_;
  int num_ref_[2] = {0, 0};
  bool mbaff_pic_ = false;
  int pic_init_qp_ = 28;
  int chroma_qp_offset_ = 0;
  bool force_intra_ = false;

  // short-term reference frames by frame_num and field, sliding window marking
  struct RefFrame {
    int frame_num = 0;
    bool marked[2] = {false, false};
  };
  std::vector<RefFrame> refs_;
  int frame_num_ = 0;
  bool reference_ = true;
  // delta_pic_order_cnt_bottom of frame pictures, 0 for the default of 2
  int bottom_delta_ = 0;
  // abs_diff_pic_num of a list 1 modification of B frames, 0 for none
  int l1_front_ = 0;
  // parity of a non-reference lone field just written, which the next field must share
  int nonref_parity_ = 0;
  // a reference lone field still marked, and the memory_management_control_operation 1 of the next picture
  bool lone_marked_ = false;
  int lone_frame_num_ = 0, lone_parity_ = 0;
  int unmark_difference_ = 0;
};

// start code, NAL header byte and the RBSP with emulation prevention
void put_nal(std::vector<uint8_t>& out, int header, const std::vector<uint8_t>& rbsp) {
  static const uint8_t start[4] = {0, 0, 0, 1};
  out.insert(out.end(), start, start + 4);
  out.push_back(static_cast<uint8_t>(header));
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

void FieldWriter::nal(std::vector<uint8_t>& out, int ref_idc, int type, const std::vector<uint8_t>& rbsp) {
  put_nal(out, (ref_idc << 5) | type, rbsp);
}

std::vector<uint8_t> FieldWriter::sps() {
  BitWriter bw;
  bw.u(8, 77);
  bw.u(8, 0);
  bw.u(8, 40);
  bw.ue(0);
  bw.ue(0);  // log2_max_frame_num_minus4
  bw.ue(0);  // pic_order_cnt_type
  bw.ue(4);  // log2_max_pic_order_cnt_lsb_minus4
  bw.ue(static_cast<uint32_t>(opt_.refs));
  bw.u(1, 0);
  bw.ue(static_cast<uint32_t>(w_ - 1));
  bw.ue(static_cast<uint32_t>(h_ / 2 - 1));
  bw.u(1, 0);  // frame_mbs_only_flag
  bw.u(1, opt_.mbaff);  // mb_adaptive_frame_field_flag
  bw.u(1, 1);  // direct_8x8_inference_flag
  bw.u(1, 0);
  bw.u(1, 0);
  bw.trailing();
  return bw.bytes();
}

std::vector<uint8_t> FieldWriter::pps() {
  BitWriter bw;
  bw.ue(0);
  bw.ue(0);
  bw.u(1, 0);  // entropy_coding_mode_flag
  bw.u(1, 1);  // bottom_field_pic_order_in_frame_present_flag
  bw.ue(0);
  bw.ue(0);
  bw.ue(0);
  bw.u(1, opt_.weights == "explicit");
  bw.u(2, opt_.weights == "explicit" ? 1 : opt_.weights == "implicit" ? 2 : 0);
  bw.se(pic_init_qp_ - 26);
  bw.se(0);
  bw.se(chroma_qp_offset_);
  bw.u(1, 1);  // deblocking_filter_control_present_flag
  bw.u(1, 0);
  bw.u(1, 0);
  bw.trailing();
  return bw.bytes();
}

// Bi-predicted weights must sum to at most 127 or 128, so B slices keep
// every weight within [-64, 64].
void FieldWriter::pred_weight_table(BitWriter& bw, int type) {
  bool b = type == PIC_B;
  int luma_denom = rnd(0, b ? 6 : 7), chroma_denom = rnd(0, b ? 6 : 7);
  auto weight = [&](int denom) {
    int lo = -(1 << denom), hi = 2 << denom;
    if (b) lo = std::max(lo, -64), hi = std::min(hi, 64);
    return std::min(127, rnd(lo, hi));
  };
  bw.ue(static_cast<uint32_t>(luma_denom));
  bw.ue(static_cast<uint32_t>(chroma_denom));
  for (int l = 0; l < (b ? 2 : 1); ++l)
    for (int i = 0; i < num_ref_[l]; ++i) {
      bool luma = chance(70);
      bw.u(1, luma);
      if (luma) {
        bw.se(weight(luma_denom));
        bw.se(rnd(-40, 40));
      }
      bool chroma = chance(60);
      bw.u(1, chroma);
      if (chroma)
        for (int c = 0; c < 2; ++c) {
          bw.se(weight(chroma_denom));
          bw.se(rnd(-40, 40));
        }
    }
}

// total coefficients of the block holding (xN, yN), -1 when it is not available
int FieldWriter::nc_of(int cur, int xN, int yN, bool chroma, int comp) const {
  int size = chroma ? 8 : 16;
  if (mbaff_pic_) {
    int xW, yW;
    int addr = mbaff_locate(cur, xN, yN, size, size, xW, yW);
    if (addr < 0 || (addr != cur && !mbs_[addr].coded)) return -1;
    const FieldMb& m = mbs_[addr];
    return chroma ? m.total_chroma[comp][2 * (yW / 4) + xW / 4] : m.total_luma[blk_at(xW, yW)];
  }
  int mx = cur % w_, my = cur / w_;
  int addr = cur;
  if (xN < 0) {
    if (mx == 0) return -1;
    addr = cur - 1;
    xN += size;
  }
  if (yN < 0) {
    if (my == 0) return -1;
    addr = cur - w_;
    yN += size;
  }
  if (addr != cur && !mbs_[addr].coded) return -1;
  const FieldMb& m = mbs_[addr];
  return chroma ? m.total_chroma[comp][2 * (yN / 4) + xN / 4] : m.total_luma[blk_at(xN, yN)];
}

// neighbouring locations in MBAFF frames, clause 6.4.12.2 (table 6-4), with
// field_of(addr) giving mb_field_decoding_flag of a decoded macroblock
template <typename FieldOf>
int mbaff_neighbour(int width_mbs, int cur, int xN, int yN, int max_w, int max_h, int& xW, int& yW,
                    FieldOf field_of) {
  int pair = cur / 2, px = pair % width_mbs, py = pair / width_mbs;
  bool top = cur % 2 == 0, frame = !field_of(cur);
  int a = px > 0 ? 2 * (pair - 1) : -1;
  int b = py > 0 ? 2 * (pair - width_mbs) : -1;
  int d = px > 0 && py > 0 ? 2 * (pair - width_mbs - 1) : -1;
  int c = py > 0 && px < width_mbs - 1 ? 2 * (pair - width_mbs + 1) : -1;
  xW = (xN + max_w) % max_w;
  int addr = -1, y = yN;
  if (yN >= max_h || (xN >= max_w && yN >= 0)) return -1;
  if (xN >= 0 && xN < max_w && yN >= 0) {
    addr = cur;
  } else if (xN < 0 && yN >= 0) {
    if (a < 0) return -1;
    bool a_field = field_of(a);
    if (frame && top) {
      addr = a + (a_field && (yN & 1));
      y = a_field ? yN >> 1 : yN;
    } else if (frame) {
      addr = a_field ? a + (yN & 1) : a + 1;
      y = a_field ? (yN + max_h) >> 1 : yN;
    } else {
      int row = 2 * yN + (top ? 0 : 1);
      addr = a_field ? a + (top ? 0 : 1) : a + (row >= max_h);
      y = a_field ? yN : row % max_h;
    }
  } else {
    // rows above: D, B or C
    int n = xN < 0 ? d : xN < max_w ? b : c;
    if (xN < 0 && frame && !top) {
      if (a < 0) return -1;
      addr = field_of(a) ? a + 1 : a;
      y = field_of(a) ? (yN + max_h) >> 1 : yN;
    } else if (xN >= 0 && xN < max_w && frame && !top) {
      addr = cur - 1;
    } else if (xN >= max_w && frame && !top) {
      return -1;
    } else if (n < 0) {
      return -1;
    } else if (frame || !top) {
      addr = n + 1;
    } else {
      addr = field_of(n) ? n : n + 1;
      y = field_of(n) ? yN : 2 * yN;
    }
  }
  yW = (y + max_h) % max_h;
  return addr;
}

int FieldWriter::mbaff_locate(int cur, int xN, int yN, int max_w, int max_h, int& xW, int& yW) const {
  return mbaff_neighbour(w_, cur, xN, yN, max_w, max_h, xW, yW, [this](int addr) { return mbs_[addr].field; });
}

// the flag of a pair whose macroblocks are both skipped, clause 7.4.4
bool FieldWriter::inferred_field(int top) const {
  int pair = top / 2;
  if (pair % w_ > 0) return mbs_[top - 2].field;
  if (pair / w_ > 0) return mbs_[2 * (pair - w_)].field;
  return false;
}

// slice data of an MBAFF frame, one pair at a time
void FieldWriter::write_mbaff_data(BitWriter& bw, int type, int& qp) {
  int run = 0;
  for (int top = 0; top < static_cast<int>(mbs_.size()); top += 2) {
    bool skip[2] = {type != PIC_I && chance(opt_.skip_pct), type != PIC_I && chance(opt_.skip_pct)};
    bool intra_pair = type != PIC_I && opt_.intra_pair_pct && chance(opt_.intra_pair_pct);
    if (intra_pair) skip[0] = skip[1] = false;
    bool field = skip[0] && skip[1] ? inferred_field(top) : chance(opt_.field_pct);
    mbs_[top].field = mbs_[top + 1].field = field;
    force_intra_ = intra_pair;
    for (int k = 0; k < 2; ++k) {
      int cur = top + k;
      if (skip[k]) {
        mbs_[cur].coded = true;
        ++run;
        continue;
      }
      if (type != PIC_I) bw.ue(static_cast<uint32_t>(run));
      run = 0;
      if (k == 0 || skip[0]) bw.u(1, field);
      // a field macroblock indexes the fields of the lists
      int saved[2] = {num_ref_[0], num_ref_[1]};
      if (field)
        for (int& n : num_ref_) n *= 2;
      write_mb(bw, cur, type, qp);
      num_ref_[0] = saved[0];
      num_ref_[1] = saved[1];
    }
  }
  force_intra_ = false;
  if (run) bw.ue(static_cast<uint32_t>(run));
}

int FieldWriter::nc_luma(int cur, int blk) const {
  int a = nc_of(cur, kBlkX[blk] - 1, kBlkY[blk], false, 0), b = nc_of(cur, kBlkX[blk], kBlkY[blk] - 1, false, 0);
  if (a >= 0 && b >= 0) return (a + b + 1) >> 1;
  return a >= 0 ? a : b >= 0 ? b : 0;
}

int FieldWriter::nc_chroma(int cur, int comp, int blk) const {
  int x = (blk % 2) * 4, y = (blk / 2) * 4;
  int a = nc_of(cur, x - 1, y, true, comp), b = nc_of(cur, x, y - 1, true, comp);
  if (a >= 0 && b >= 0) return (a + b + 1) >> 1;
  return a >= 0 ? a : b >= 0 ? b : 0;
}

// Few and small levels keep every transform value inside 16 bits, as a
// conforming stream must, because ffmpeg wraps where the model saturates.
std::vector<int> FieldWriter::random_levels(int count) {
  std::vector<int> lv(count, 0);
  int n = rnd(0, std::min(count, 4));
  for (int k = 0; k < n; ++k) {
    int v = chance(70) ? 1 : rnd(2, 3);
    lv[rnd(0, count - 1)] = chance(50) ? v : -v;
  }
  return lv;
}

// residual_block_cavlc, clause 7.3.5.3.2, levels in scan order
void FieldWriter::residual_block(BitWriter& bw, const std::vector<int>& levels, int nc) {
  const int max_coeff = static_cast<int>(levels.size());
  int last = -1;
  for (int i = 0; i < max_coeff; ++i)
    if (levels[i]) last = i;
  std::vector<int> level, run;
  int zeros = 0;
  for (int i = last; i >= 0; --i) {
    if (levels[i]) {
      if (!level.empty()) run.push_back(zeros);
      level.push_back(levels[i]);
      zeros = 0;
    } else {
      ++zeros;
    }
  }
  if (!level.empty()) run.push_back(zeros);
  int tc = static_cast<int>(level.size());
  int t1 = 0;
  while (t1 < tc && t1 < 3 && std::abs(level[t1]) == 1) ++t1;
  Code token = vlc_.coeff_token(nc, t1, tc);
  bw.u(token.len, token.bits);
  if (tc == 0) return;
  for (int i = 0; i < t1; ++i) bw.u(1, level[i] < 0);

  int suffix_length = tc > 10 && t1 < 3 ? 1 : 0;
  for (int i = t1; i < tc; ++i) {
    int v = level[i];
    int code = v > 0 ? 2 * v - 2 : -2 * v - 1;
    if (i == t1 && t1 < 3) code -= 2;
    int prefix, suffix = 0, suffix_size = suffix_length;
    if (suffix_length == 0) {
      if (code < 14) {
        prefix = code;
      } else if (code < 30) {
        prefix = 14;
        suffix = code - 14;
        suffix_size = 4;
      } else {
        prefix = 15;
        suffix = code - 30;
        suffix_size = 12;
      }
    } else if (code < (15 << suffix_length)) {
      prefix = code >> suffix_length;
      suffix = code & ((1 << suffix_length) - 1);
    } else {
      prefix = 15;
      suffix = code - (15 << suffix_length);
      suffix_size = 12;
    }
    bw.u(prefix, 0);
    bw.u(1, 1);
    if (suffix_size) bw.u(suffix_size, static_cast<uint32_t>(suffix));
    if (suffix_length == 0) suffix_length = 1;
    if (std::abs(v) > (3 << (suffix_length - 1)) && suffix_length < 6) ++suffix_length;
  }

  int total_zeros = last + 1 - tc;
  if (tc < max_coeff) {
    Code tz = vlc_.total_zeros(max_coeff == 4, tc, total_zeros);
    bw.u(tz.len, tz.bits);
  }
  int zeros_left = total_zeros;
  for (int i = 0; i < tc - 1 && zeros_left > 0; ++i) {
    Code rb = vlc_.run_before(zeros_left, run[i]);
    bw.u(rb.len, rb.bits);
    zeros_left -= run[i];
  }
}

void FieldWriter::write_ref_idx(BitWriter& bw, int list) {
  int n = num_ref_[list];
  if (n < 2) return;
  int v = rnd(0, n - 1);
  if (n == 2)
    bw.u(1, v ? 0 : 1);
  else
    bw.ue(static_cast<uint32_t>(v));
}

void FieldWriter::write_mvd(BitWriter& bw) {
  for (int c = 0; c < 2; ++c) bw.se(chance(opt_.far_pct) ? rnd(-300, 300) : rnd(-opt_.mvd_max, opt_.mvd_max));
}

void FieldWriter::write_residual(BitWriter& bw, int cur, int cbp, int& qp) {
  FieldMb& mb = mbs_[cur];
  int code = -1;
  for (int k = 0; k < 48; ++k)
    if (hv::kCbpInter420[k] == cbp) code = k;
  bw.ue(static_cast<uint32_t>(code));
  if (cbp) {
    int delta = chance(30) ? rnd(-3, 3) : 0;
    if (qp + delta < 16 || qp + delta > 34) delta = 0;
    bw.se(delta);
    qp += delta;
  }
  for (int blk = 0; blk < 16; ++blk) {
    mb.total_luma[blk] = 0;
    if (!((cbp >> (blk / 4)) & 1)) continue;
    std::vector<int> lv = random_levels(16);
    residual_block(bw, lv, nc_luma(cur, blk));
    for (int v : lv) mb.total_luma[blk] += v != 0;
  }
  int cbp_chroma = cbp / 16;
  if (cbp_chroma)
    for (int c = 0; c < 2; ++c) residual_block(bw, random_levels(4), -1);
  for (int c = 0; c < 2; ++c)
    for (int blk = 0; blk < 4; ++blk) {
      mb.total_chroma[c][blk] = 0;
      if (cbp_chroma < 2) continue;
      std::vector<int> lv = random_levels(15);
      residual_block(bw, lv, nc_chroma(cur, c, blk));
      for (int v : lv) mb.total_chroma[c][blk] += v != 0;
    }
}

// one coded macroblock of a P or B slice, or of an I slice
void FieldWriter::write_mb(BitWriter& bw, int cur, int type, int& qp) {
  static const int kBPred[23][2] = {{0, 0}, {1, 0}, {2, 0}, {3, 0}, {1, 1}, {1, 1}, {2, 2}, {2, 2},
                                    {1, 2}, {1, 2}, {2, 1}, {2, 1}, {1, 3}, {1, 3}, {2, 3}, {2, 3},
                                    {3, 1}, {3, 1}, {3, 2}, {3, 2}, {3, 3}, {3, 3}, {0, 0}};
  static const int kBSubPred[13] = {0, 1, 2, 3, 1, 1, 2, 2, 3, 3, 1, 2, 3};
  static const int kBSubParts[13] = {0, 1, 1, 1, 2, 2, 2, 2, 2, 2, 4, 4, 4};
  static const int kPSubParts[4] = {1, 2, 2, 4};
  FieldMb& mb = mbs_[cur];
  mb.coded = true;
  bool b = type == PIC_B;

  // Intra16x16 DC prediction with a luma DC block only, valid beside any neighbour
  if (type == PIC_I || force_intra_ || chance(opt_.intra_pct)) {
    int offset = type == PIC_I ? 0 : b ? 23 : 5;
    bw.ue(static_cast<uint32_t>(offset + 3));
    bw.ue(0);
    bw.se(0);
    residual_block(bw, random_levels(16), nc_luma(cur, 0));
    for (auto& t : mb.total_luma) t = 0;
    for (auto& c : mb.total_chroma)
      for (auto& t : c) t = 0;
    return;
  }

  // B_Direct_16x16, or B_8x8 with half its blocks direct on average
  bool direct = b && opt_.direct_pct && chance(opt_.direct_pct);
  int mb_type = direct ? (chance(50) ? 0 : 22) : b ? rnd(0, 22) : rnd(0, num_ref_[0] > 1 ? 4 : 3);
  bw.ue(static_cast<uint32_t>(mb_type));
  if ((!b && mb_type >= 3) || (b && mb_type == 22)) {
    int sub[4];
    for (int i = 0; i < 4; ++i) {
      sub[i] = direct ? (chance(50) ? 0 : rnd(1, 12)) : b ? rnd(0, 12) : rnd(0, 3);
      bw.ue(static_cast<uint32_t>(sub[i]));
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
    int parts = b ? (mb_type <= 3 ? 1 : 2) : (mb_type == 0 ? 1 : 2);
    for (int l = 0; l < 2; ++l)
      for (int i = 0; i < parts; ++i)
        if ((b ? kBPred[mb_type][i] : 1) & (1 << l)) write_ref_idx(bw, l);
    for (int l = 0; l < 2; ++l)
      for (int i = 0; i < parts; ++i)
        if ((b ? kBPred[mb_type][i] : 1) & (1 << l)) write_mvd(bw);
  }
  int cbp = chance(40) ? 0 : rnd(0, 15) | (rnd(0, 2) << 4);
  write_residual(bw, cur, cbp, qp);
}

// parity 0 for a frame picture, 1 for a top and 2 for a bottom field, poc of
// the field or of the frame's top field
std::vector<uint8_t> FieldWriter::picture(int type, bool idr, int frame_num, int parity, int poc) {
  BitWriter bw;
  bool b = type == PIC_B;
  int qp = pic_init_qp_ + rnd(-4, 4);
  bw.ue(0);
  bw.ue(static_cast<uint32_t>(type));
  bw.ue(0);
  bw.u(4, static_cast<uint32_t>(frame_num & 15));
  bw.u(1, parity != 0);
  if (parity) bw.u(1, parity == 2);
  if (idr) bw.ue(0);
  bw.u(8, static_cast<uint32_t>(poc & 255));
  if (!parity) bw.se(bottom_delta_ ? bottom_delta_ : opt_.bottom_first ? -2 : 2);
  if (b) {
    bool spatial = opt_.direct == "spatial" || (opt_.direct == "random" && chance(50));
    bw.u(1, spatial);
  }
  if (type != PIC_I) {
    bw.u(1, 1);
    bw.ue(static_cast<uint32_t>(num_ref_[0] - 1));
    if (b) bw.ue(static_cast<uint32_t>(num_ref_[1] - 1));
    bw.u(1, 0);
    if (b && opt_.reorder && parity) {
      // the field of the previous frame with the other parity moves to the
      // front of list 1, so co-located fields of either parity occur
      bw.u(1, 1);
      bw.ue(0);
      bw.ue(2);
      bw.ue(3);
    } else if (b && l1_front_ && !parity) {
      bw.u(1, 1);
      bw.ue(0);
      bw.ue(static_cast<uint32_t>(l1_front_ - 1));
      bw.ue(3);
    } else if (b) {
      bw.u(1, 0);
    }
  }
  if ((opt_.weights == "explicit" && type != PIC_I)) pred_weight_table(bw, type);
  if (reference_ && idr) {
    bw.u(1, 0);
    bw.u(1, 0);
  } else if (reference_ && unmark_difference_) {
    bw.u(1, 1);
    bw.ue(1);
    bw.ue(static_cast<uint32_t>(unmark_difference_ - 1));
    bw.ue(0);
  } else if (reference_) {
    bw.u(1, 0);
  }
  bw.se(qp - pic_init_qp_);
  int idc = opt_.deblock >= 0 ? opt_.deblock : rnd(0, 2);
  bw.ue(static_cast<uint32_t>(idc));
  if (idc != 1) {
    bw.se(rnd(-3, 3));
    bw.se(rnd(-3, 3));
  }

  int count = parity ? w_ * h_ / 2 : w_ * h_;
  mbs_.assign(count, FieldMb());
  mbaff_pic_ = opt_.mbaff && !parity;
  if (mbaff_pic_) {
    write_mbaff_data(bw, type, qp);
  } else if (type == PIC_I) {
    for (int k = 0; k < count; ++k) write_mb(bw, k, type, qp);
  } else {
    int run = 0;
    int skip_pct = b && opt_.b_second_field ? 100 : opt_.skip_pct;
    for (int k = 0; k < count; ++k) {
      if (chance(skip_pct)) {
        mbs_[k].coded = true;
        ++run;
        continue;
      }
      bw.ue(static_cast<uint32_t>(run));
      run = 0;
      write_mb(bw, k, type, qp);
    }
    if (run) bw.ue(static_cast<uint32_t>(run));
  }
  bw.trailing();
  return bw.bytes();
}

// Frames are coded in the order I0 P2 B1 P4 B3 and so on, every picture a
// reference, each as two field pictures in the order of the field parity
// option or as one frame picture. The second field of the first frame is a
// P field that refers to the first. With --b-fields-over-frames every P
// frame is a frame picture and every B frame a field pair, so each B field
// takes its co-located motion from a frame. A lone field follows the frame
// of its option in decoding order and lies four order counts before it in
// output order, so it can be the first entry of list 1 for the B field of
// its parity in the frame before. A reference lone field is followed by a
// field pair whose second field drops it with memory_management_control_operation 1.
// Clause 8.2.4.2.1 leaves such a field out of the lists of frame pictures,
// while ffmpeg puts its frame store in them.
std::vector<uint8_t> FieldWriter::run() {
  std::vector<uint8_t> out;
  pic_init_qp_ = rnd(22, 30);
  chroma_qp_offset_ = rnd(-4, 4);
  nal(out, 3, 7, sps());
  nal(out, 3, 8, pps());
  if (opt_.b_second_field) {
    b_second_field(out);
    return out;
  }
  if (opt_.colocated_tie) {
    colocated_tie(out);
    return out;
  }
  const int step = opt_.lone_fields.empty() ? 4 : 8;
  for (int k = 0; k < opt_.frames; ++k) {
    int display = k == 0 ? 0 : k % 2 ? k + 1 : k - 1;
    int type = k == 0 ? PIC_I : k % 2 ? PIC_P : PIC_B;
    int frame_num = frame_num_++;

    // a frame picture of the same stream, whose bottom field follows the top one by 2 in order count
    bool frame = opt_.b_fields_over_frames ? type == PIC_P : opt_.frames_only || (k > 0 && chance(opt_.frame_pct));
    if (lone_marked_) frame = false;
    if (frame) {
      // lone fields count in the sliding window and may leave a frame picture no reference frame
      int frames_before = ref_frames();
      if (frames_before == 0) type = PIC_I;
      num_ref_[0] = type == PIC_I ? 0 : rnd(1, std::min(frames_before, 8));
      num_ref_[1] = type == PIC_B ? rnd(1, std::min(frames_before, 8)) : 0;
      nal(out, 1, k == 0 ? 5 : 1, picture(type, k == 0, frame_num, 0, step * display + (opt_.bottom_first ? 2 : 0)));
      mark(frame_num, 0, false);
    }
    for (int f = 0; f < 2 && !frame; ++f) {
      int bottom = opt_.bottom_first ? 1 - f : f;
      int field_type = k == 0 && f == 1 ? PIC_P : type;
      bool idr = k == 0 && f == 0;
      if (f == 0 && nonref_parity_ && nonref_parity_ != bottom + 1) {
        fprintf(stderr, "error: a non-reference lone field after frame %d comes before a field of the other parity\n",
                k - 1);
        exit(2);
      }

      // reference fields after the sliding window of the first field
      int fields = ref_fields();
      for (int l = 0; l < 2; ++l) num_ref_[l] = 0;
      if (field_type != PIC_I) num_ref_[0] = rnd(1, std::min(fields, 8));
      if (field_type == PIC_B) num_ref_[1] = rnd(1, std::min(fields, 8));

      // Temporal direct finds every field that the co-located frame refers to in list 0.
      if (field_type == PIC_B && opt_.b_fields_over_frames) num_ref_[0] = std::min(fields, 8);

      // the second field drops a reference lone field before it
      unmark_difference_ = 0;
      if (f == 1 && lone_marked_ && marked(lone_frame_num_, lone_parity_)) {
        int wrap = (lone_frame_num_ & 15) > (frame_num & 15) ? (lone_frame_num_ & 15) - 16 : lone_frame_num_ & 15;
        int lone_pic_num = 2 * wrap + (lone_parity_ == bottom + 1 ? 1 : 0);
        unmark_difference_ = 2 * (frame_num & 15) + 1 - lone_pic_num;
      }
      std::vector<uint8_t> rbsp = picture(field_type, idr, frame_num, bottom + 1, step * display + 2 * f);
      nal(out, 1, idr ? 5 : 1, rbsp);
      mark(frame_num, bottom + 1, f == 1);
      if (f == 1 && lone_marked_) {
        unmark(lone_frame_num_, lone_parity_);
        lone_marked_ = false;
      }
      unmark_difference_ = 0;
    }
    nonref_parity_ = 0;
    for (const FieldOptions::Lone& lone : opt_.lone_fields)
      if (lone.after == k) lone_field(out, lone, display > 0 ? step * display - 4 : 4);
  }
  return out;
}

// A P field, or an I field when no reference field is left. A non-reference
// field keeps the frame_num of the next reference picture. ffmpeg takes a
// field of the other parity with the same frame_num as its second field and
// then fails on the mixed reference flags, so a non-reference lone field is
// never followed by one.
void FieldWriter::lone_field(std::vector<uint8_t>& out, const FieldOptions::Lone& lone, int poc) {
  if (nonref_parity_ && nonref_parity_ != lone.parity) {
    fprintf(stderr, "error: a non-reference lone field is followed by a lone field of the other parity\n");
    exit(2);
  }
  nonref_parity_ = lone.reference ? 0 : lone.parity;
  int fields = ref_fields();
  int type = fields ? PIC_P : PIC_I;
  num_ref_[0] = fields ? rnd(1, std::min(fields, 8)) : 0;
  num_ref_[1] = 0;
  int frame_num = lone.reference ? frame_num_++ : frame_num_;
  reference_ = lone.reference;
  nal(out, lone.reference ? 1 : 0, 1, picture(type, false, frame_num, lone.parity, poc));
  mark(frame_num, lone.parity, false);
  reference_ = true;
  if (lone.reference) {
    lone_marked_ = true;
    lone_frame_num_ = frame_num;
    lone_parity_ = lone.parity;
  }
}

// Table 8-6 takes the bottom field of a complementary field pair as the
// co-located field of a frame macroblock when the two fields are equally far
// from the current picture in order count. An IDR frame comes first, then a
// P field pair (with --mbaff a P MBAFF frame) whose fields have the order
// counts 4 and 12, then a B frame with 8 and 10 that names the pair first in
// list 1 by ref_pic_list_modification.
void FieldWriter::colocated_tie(std::vector<uint8_t>& out) {
  const bool bff = opt_.bottom_first;
  num_ref_[0] = num_ref_[1] = 0;
  nal(out, 1, 5, picture(PIC_I, true, 0, 0, bff ? 2 : 0));
  mark(0, 0, false);

  const int near = 4, far = 12;
  if (opt_.mbaff) {
    bottom_delta_ = bff ? near - far : far - near;
    num_ref_[0] = rnd(1, std::min(ref_frames(), 8));
    nal(out, 1, 1, picture(PIC_P, false, 1, 0, bff ? far : near));
    mark(1, 0, false);
  } else {
    for (int f = 0; f < 2; ++f) {
      int parity = (f == 0) != bff ? 1 : 2;
      num_ref_[0] = rnd(1, std::min(ref_fields(), 8));
      nal(out, 1, 1, picture(PIC_P, false, 1, parity, f == 0 ? near : far));
      mark(1, parity, f == 1);
    }
  }

  bottom_delta_ = bff ? -2 : 2;
  l1_front_ = 1;
  num_ref_[0] = std::min(ref_frames(), 8);
  num_ref_[1] = rnd(1, num_ref_[0]);
  nal(out, 1, 1, picture(PIC_B, false, 2, 0, bff ? 10 : 8));
  l1_front_ = 0;
  bottom_delta_ = 0;
}

// Sliding window marking of clause 8.2.5.3. The second field of a reference
// frame joins its first field, and every other reference picture first
// drops the frame with the lowest FrameNumWrap when the window is full.
void FieldWriter::mark(int frame_num, int parity, bool second_field) {
  if (!reference_) return;
  frame_num &= 15;
  if (second_field && !refs_.empty() && refs_.back().frame_num == frame_num) {
    refs_.back().marked[parity - 1] = true;
    return;
  }
  auto wrap = [&](const RefFrame& r) { return r.frame_num > frame_num ? r.frame_num - 16 : r.frame_num; };
  if (static_cast<int>(refs_.size()) >= opt_.refs) {
    auto oldest = std::min_element(refs_.begin(), refs_.end(),
                                   [&](const RefFrame& a, const RefFrame& b) { return wrap(a) < wrap(b); });
    refs_.erase(oldest);
  }
  RefFrame r;
  r.frame_num = frame_num;
  r.marked[0] = parity != 2;
  r.marked[1] = parity != 1;
  refs_.push_back(r);
}

bool FieldWriter::marked(int frame_num, int parity) const {
  for (const RefFrame& r : refs_)
    if (r.frame_num == (frame_num & 15) && r.marked[parity - 1]) return true;
  return false;
}

void FieldWriter::unmark(int frame_num, int parity) {
  for (size_t i = 0; i < refs_.size(); ++i) {
    RefFrame& r = refs_[i];
    if (r.frame_num != (frame_num & 15)) continue;
    r.marked[parity - 1] = false;
    if (!r.marked[0] && !r.marked[1]) refs_.erase(refs_.begin() + static_cast<long>(i));
    return;
  }
}

int FieldWriter::ref_frames() const {
  int n = 0;
  for (const RefFrame& r : refs_) n += r.marked[0] && r.marked[1];
  return n;
}

int FieldWriter::ref_fields() const {
  int n = 0;
  for (const RefFrame& r : refs_) n += r.marked[0] + r.marked[1];
  return n;
}

// One frame of an I field and a B second field over it, every macroblock of
// the B field skipped, so both lists hold the I field alone. With
// --older-frame the frames I P I P I come first, one reference frame each.
// The harness's driver gives a new frame the lowest free DPB buffer and every
// IDR frees the others, so the second P frame and then the field pair land
// in buffer 0.
void FieldWriter::b_second_field(std::vector<uint8_t>& out) {
  int frame_num = 0;
  if (opt_.older_frame) {
    for (int k = 0; k < 5; ++k) {
      bool idr = k % 2 == 0;
      num_ref_[0] = idr ? 0 : 1;
      num_ref_[1] = 0;
      nal(out, 1, idr ? 5 : 1, picture(idr ? PIC_I : PIC_P, idr, idr ? 0 : 1, 0, idr ? 0 : 4));
    }
    frame_num = 1;
  }

  int first = opt_.bottom_first ? 2 : 1;
  bool idr = !opt_.older_frame;
  num_ref_[0] = num_ref_[1] = 0;
  nal(out, 1, idr ? 5 : 1, picture(PIC_I, idr, frame_num, first, 4 * frame_num));
  num_ref_[0] = num_ref_[1] = 1;
  nal(out, 1, 1, picture(PIC_B, false, frame_num, 3 - first, 4 * frame_num + 2));
}

// Rewrites a stream so that its P and B slices carry explicit weights. The
// picture parameter sets get weighted_pred_flag 1 and weighted_bipred_idc 1,
// every P and B slice header a random pred_weight_table, and the slice data
// is copied unchanged, so the stream stays decodable while the pictures
// drift from what the encoder reconstructed.
class WeightInjector {
 public:
  explicit WeightInjector(uint64_t seed) : rng_(seed) {}
  bool run(const std::vector<uint8_t>& in, std::vector<uint8_t>& out, std::string& err);

 private:
  int rnd(int lo, int hi) { return lo + static_cast<int>(rng_() % static_cast<uint64_t>(hi - lo + 1)); }
  std::vector<uint8_t> pps(hv::BitReader& br);
  bool slice(hv::BitReader& br, const hv::NalUnit& nal, std::vector<uint8_t>& rbsp, std::string& err);

  std::mt19937_64 rng_;
  hv::Sps sps_[32];
  hv::Pps pps_[256];
};

// the rest of a unit up to its rbsp_stop_one_bit, then the trailing bits
void copy_to_stop(hv::BitReader& br, BitWriter& bw) {
  std::vector<int> bits;
  while (br.bits_left_raw() > 0) bits.push_back(static_cast<int>(br.u1()));
  while (!bits.empty() && bits.back() == 0) bits.pop_back();
  if (!bits.empty()) bits.pop_back();
  for (int b : bits) bw.bit(b);
  bw.trailing();
}

std::vector<uint8_t> WeightInjector::pps(hv::BitReader& br) {
  BitWriter bw;
  bw.ue(br.ue());
  bw.ue(br.ue());
  bw.u(1, br.u1());
  bw.u(1, br.u1());
  bw.ue(br.ue());  // num_slice_groups_minus1, 0 in the streams this is used on
  bw.ue(br.ue());
  bw.ue(br.ue());
  br.u(3);
  bw.u(1, 1);
  bw.u(2, 1);
  copy_to_stop(br, bw);
  return bw.bytes();
}

bool WeightInjector::slice(hv::BitReader& br, const hv::NalUnit& nal, std::vector<uint8_t>& rbsp, std::string& err) {
  BitWriter bw;
  auto cu = [&](int n) {
    uint32_t v = n ? br.u(n) : 0;
    if (n) bw.u(n, v);
    return v;
  };
  auto cue = [&]() {
    uint32_t v = br.ue();
    bw.ue(v);
    return v;
  };
  auto cse = [&]() {
    int v = br.se();
    bw.se(v);
    return v;
  };

  cue();
  int type = static_cast<int>(cue()) % 5;
  int pps_id = static_cast<int>(cue());
  if (pps_id > 255 || !pps_[pps_id].valid || !sps_[pps_[pps_id].seq_parameter_set_id].valid) {
    err = "slice without parameter sets";
    return false;
  }
  const hv::Pps& p = pps_[pps_id];
  const hv::Sps& s = sps_[p.seq_parameter_set_id];
  if (s.separate_colour_plane_flag) cu(2);
  cu(s.log2_max_frame_num_minus4 + 4);
  bool field = false;
  if (!s.frame_mbs_only_flag && cu(1)) {
    field = true;
    cu(1);
  }
  if (nal.nal_unit_type == 5) cue();
  if (s.pic_order_cnt_type == 0) {
    cu(s.log2_max_pic_order_cnt_lsb_minus4 + 4);
    if (p.bottom_field_pic_order_in_frame_present_flag && !field) cse();
  }
  if (s.pic_order_cnt_type == 1 && !s.delta_pic_order_always_zero_flag) {
    cse();
    if (p.bottom_field_pic_order_in_frame_present_flag && !field) cse();
  }
  if (p.redundant_pic_cnt_present_flag) cue();
  if (type == 1) cu(1);
  int num_ref[2] = {p.num_ref_idx_l0_default_active_minus1 + 1, p.num_ref_idx_l1_default_active_minus1 + 1};
  if ((type == 0 || type == 1) && cu(1)) {
    num_ref[0] = static_cast<int>(cue()) + 1;
    if (type == 1) num_ref[1] = static_cast<int>(cue()) + 1;
  }
  if (type == 0 || type == 1)
    for (int l = 0; l < (type == 1 ? 2 : 1); ++l)
      if (cu(1))
        for (;;) {
          uint32_t idc = cue();
          if (idc == 3) break;
          if (idc > 3 || br.overrun()) {
            err = "ref_pic_list_modification malformed";
            return false;
          }
          cue();
        }

  // pred_weight_table, bi-predicted weights kept within [-64, 64]
  if (type == 0 || type == 1) {
    bool b = type == 1;
    bool chroma = s.ChromaArrayType() != 0;
    int luma_denom = rnd(0, b ? 6 : 7), chroma_denom = rnd(0, b ? 6 : 7);
    auto weight = [&](int denom) {
      int lo = -(1 << denom), hi = 2 << denom;
      if (b) lo = std::max(lo, -64), hi = std::min(hi, 64);
      return std::min(127, rnd(lo, hi));
    };
    bw.ue(static_cast<uint32_t>(luma_denom));
    if (chroma) bw.ue(static_cast<uint32_t>(chroma_denom));
    for (int l = 0; l < (b ? 2 : 1); ++l)
      for (int i = 0; i < num_ref[l]; ++i) {
        bool luma_flag = rnd(0, 9) < 7;
        bw.u(1, luma_flag);
        if (luma_flag) {
          bw.se(weight(luma_denom));
          bw.se(rnd(-20, 20));
        }
        if (!chroma) continue;
        bool chroma_flag = rnd(0, 9) < 6;
        bw.u(1, chroma_flag);
        if (chroma_flag)
          for (int c = 0; c < 2; ++c) {
            bw.se(weight(chroma_denom));
            bw.se(rnd(-20, 20));
          }
      }
  }

  // dec_ref_pic_marking, cabac_init_idc, slice_qp_delta and the loop filter
  if (nal.nal_ref_idc) {
    if (nal.nal_unit_type == 5) {
      cu(2);
    } else if (cu(1)) {
      for (;;) {
        uint32_t op = cue();
        if (op == 0) break;
        if (op > 6 || br.overrun()) {
          err = "dec_ref_pic_marking malformed";
          return false;
        }
        if (op == 1 || op == 3) cue();
        if (op == 2) cue();
        if (op == 3 || op == 6) cue();
        if (op == 4) cue();
      }
    }
  }
  if (p.entropy_coding_mode_flag && type != 2) cue();
  cse();
  if (p.deblocking_filter_control_present_flag && cue() != 1) {
    cse();
    cse();
  }

  // slice data, realigned for CABAC
  if (!p.entropy_coding_mode_flag) {
    copy_to_stop(br, bw);
  } else {
    while (!br.byte_aligned()) br.u1();
    while (!bw.aligned()) bw.bit(1);
    while (br.bits_left_raw() > 0) bw.u(8, br.u(8));
  }
  if (br.overrun()) {
    err = "slice ends inside its header";
    return false;
  }
  rbsp = bw.bytes();
  return true;
}

bool WeightInjector::run(const std::vector<uint8_t>& in, std::vector<uint8_t>& out, std::string& err) {
  hv::SpanMem mem(in.data(), in.size());
  for (const hv::NalUnit& nal : hv::split_annexb(in.data(), in.size(), 0)) {
    hv::BitReader br(&mem, nal.addr + nal.header_bytes, nal.addr + nal.size);
    int header = in[nal.addr];
    if (nal.nal_unit_type == 8) {
      hv::BitReader parse = br;
      hv::Pps p;
      if (!hv::parse_pps(parse, sps_, p, err)) return false;
      pps_[p.pic_parameter_set_id] = p;
      put_nal(out, header, pps(br));
      continue;
    }
    if (nal.nal_unit_type == 1 || nal.nal_unit_type == 5) {
      std::vector<uint8_t> rbsp;
      if (!slice(br, nal, rbsp, err)) return false;
      put_nal(out, header, rbsp);
      continue;
    }
    if (nal.nal_unit_type == 7) {
      hv::Sps s;
      if (!hv::parse_sps(br, s, err)) return false;
      sps_[s.seq_parameter_set_id] = s;
    }
    static const uint8_t start[4] = {0, 0, 0, 1};
    out.insert(out.end(), start, start + 4);
    out.insert(out.end(), in.begin() + nal.addr, in.begin() + nal.addr + nal.size);
  }
  return true;
}

}  // namespace

#include "hv_cabac_mbaff.h"

int main(int argc, char** argv) {
  FieldOptions o;
  CabacMbaffOptions mo;
  bool cabac_mbaff = false;
  for (int i = 1; i < argc; ++i) {
    std::string a = argv[i];
    auto value = [&]() {
      if (i + 1 >= argc) field_usage("missing value");
      return std::string(argv[++i]);
    };
    if (a == "--out") o.out = value();
    else if (a == "--seed") o.seed = strtoull(value().c_str(), nullptr, 0);
    else if (a == "--size") {
      std::string v = value();
      if (sscanf(v.c_str(), "%dx%d", &o.width, &o.height) != 2) field_usage("--size wants WxH");
    } else if (a == "--frames") o.frames = atoi(value().c_str());
    else if (a == "--refs") o.refs = atoi(value().c_str());
    else if (a == "--weights") o.weights = value();
    else if (a == "--direct") o.direct = value();
    else if (a == "--bottom-first") o.bottom_first = true;
    else if (a == "--skip-pct") o.skip_pct = atoi(value().c_str());
    else if (a == "--intra-pct") o.intra_pct = atoi(value().c_str());
    else if (a == "--far-pct") o.far_pct = atoi(value().c_str());
    else if (a == "--mvd-max") o.mvd_max = atoi(value().c_str());
    else if (a == "--deblock") o.deblock = atoi(value().c_str());
    else if (a == "--reorder") o.reorder = true;
    else if (a == "--frame-pct") o.frame_pct = atoi(value().c_str());
    else if (a == "--frames-only") o.frames_only = true;
    else if (a == "--mbaff") o.mbaff = true;
    else if (a == "--cabac") o.cabac = true;
    else if (a == "--all-kinds") o.all_kinds = true;
    else if (a == "--b-second-field") o.b_second_field = true;
    else if (a == "--older-frame") o.older_frame = true;
    else if (a == "--b-fields-over-frames") o.b_fields_over_frames = true;
    else if (a == "--intra-pair-pct") o.intra_pair_pct = atoi(value().c_str());
    else if (a == "--direct-pct") o.direct_pct = atoi(value().c_str());
    else if (a == "--add-weights") o.add_weights = value();
    else if (a == "--lone-field") {
      std::string v = value();
      char parity[16] = {}, kind[16] = {};
      FieldOptions::Lone lone;
      int n = sscanf(v.c_str(), "%d:%15[a-z]:%15[a-z]", &lone.after, parity, kind);
      if (n < 2 || (strcmp(parity, "top") && strcmp(parity, "bottom")) || (n == 3 && strcmp(kind, "nonref")))
        field_usage("--lone-field wants K:top or K:bottom, with :nonref for a non-reference field");
      lone.parity = strcmp(parity, "top") ? 2 : 1;
      lone.reference = n < 3;
      o.lone_fields.push_back(lone);
    } else if (a == "--colocated-tie") o.colocated_tie = true;
    else if (a == "--cabac-mbaff") cabac_mbaff = true;
    else if (a == "--layout") mo.layout = value();
    else if (a == "--p-layout") {
      mo.p_layout = value();
      mo.p_layout_given = true;
    } else if (a == "--slice-starts") {
      std::string v = value();
      for (size_t start = 0; start < v.size();) {
        size_t end = v.find(',', start);
        if (end == std::string::npos) end = v.size();
        mo.slice_starts.push_back(atoi(v.substr(start, end - start).c_str()));
        start = end + 1;
      }
    } else if (a == "--slice-pct") mo.slice_pct = atoi(value().c_str());
    else if (a == "--field-pct") o.field_pct = mo.field_pct = atoi(value().c_str());
    else if (a == "--pcm-pct") mo.pcm_pct = atoi(value().c_str());
    else if (a == "--i16-pct") mo.i16_pct = atoi(value().c_str());
    else if (a == "--coded-pct") mo.coded_pct = atoi(value().c_str());
    else if (a == "--qp") {
      std::string v = value();
      if (sscanf(v.c_str(), "%d:%d", &mo.qp_min, &mo.qp_max) != 2) field_usage("--qp wants MIN:MAX");
    } else if (a == "--qp-deltas") {
      // ADDR:DELTA pairs separated by commas, ADDR a macroblock address or last,
      // or none for every delta 0
      mo.deltas_given = true;
      std::string v = value();
      size_t start = v == "none" ? v.size() : 0;
      while (start < v.size()) {
        size_t end = v.find(',', start);
        if (end == std::string::npos) end = v.size();
        std::string item = v.substr(start, end - start);
        size_t colon = item.find(':');
        if (colon == std::string::npos) field_usage("--qp-deltas wants ADDR:DELTA,...");
        std::string addr = item.substr(0, colon);
        mo.deltas[addr == "last" ? -1 : atoi(addr.c_str())] = atoi(item.c_str() + colon + 1);
        start = end + 1;
      }
    } else if (a == "--p-frames") {
      mo.p_frames = true;
    } else if (a == "--lead-plain") {
      mo.lead_plain = true;
      mo.lead_delta = atoi(value().c_str());
    } else field_usage(("unknown option " + a).c_str());
  }
  if (o.out.empty()) field_usage("no --out given");
  std::vector<uint8_t> bytes;
  if (!o.add_weights.empty()) {
    FILE* in = fopen(o.add_weights.c_str(), "rb");
    if (!in) {
      fprintf(stderr, "cannot read %s\n", o.add_weights.c_str());
      return 1;
    }
    std::vector<uint8_t> data;
    uint8_t buf[65536];
    size_t n;
    while ((n = fread(buf, 1, sizeof buf, in)) > 0) data.insert(data.end(), buf, buf + n);
    fclose(in);
    WeightInjector w(o.seed);
    std::string err;
    if (!w.run(data, bytes, err)) {
      fprintf(stderr, "%s: %s\n", o.add_weights.c_str(), err.c_str());
      return 1;
    }
  }
  if (o.width < 48 || o.width % 16 || o.height < 64 || o.height % 32) field_usage("--size wants whole macroblock pairs");
  if (o.refs < 1 || o.refs > 15) field_usage("--refs must be 1 to 15");
  if (o.b_second_field && o.refs != 1) field_usage("--b-second-field wants --refs 1");
  for (size_t i = 0; i < o.lone_fields.size(); ++i) {
    int after = o.lone_fields[i].after;
    if (after < 0 || after >= o.frames) field_usage("--lone-field wants K below --frames");
    for (size_t j = 0; j < i; ++j)
      if (o.lone_fields[j].after == after) field_usage("--lone-field takes one field after each frame");
  }
  if ((!o.lone_fields.empty() || o.colocated_tie) &&
      (cabac_mbaff || o.cabac || o.all_kinds || o.b_second_field || o.b_fields_over_frames || !o.add_weights.empty()))
    field_usage("--lone-field and --colocated-tie take the CAVLC field writer only");
  if (!o.lone_fields.empty() && o.colocated_tie) field_usage("--lone-field and --colocated-tie are separate streams");
  if (o.frames < (cabac_mbaff && mo.lead_plain ? 0 : 1) || o.frames > 60) field_usage("--frames must be 1 to 60");
  if (o.mvd_max < 0 || o.mvd_max > 300) field_usage("--mvd-max must be 0 to 300");
  if (o.weights != "none" && o.weights != "explicit" && o.weights != "implicit") field_usage("bad --weights");
  if (o.direct != "spatial" && o.direct != "temporal" && o.direct != "random") field_usage("bad --direct");
  if (cabac_mbaff) {
    if (mo.qp_min < 0 || mo.qp_max > 51 || mo.qp_min > mo.qp_max) field_usage("--qp wants 0 <= MIN <= MAX <= 51");
    if (mo.pcm_pct + mo.i16_pct > 100) field_usage("--pcm-pct and --i16-pct add up to more than 100");
    if (o.b_fields_over_frames && (!mo.p_frames || mo.lead_plain))
      field_usage("--cabac-mbaff --b-fields-over-frames wants --p-frames and no --lead-plain");
    if (o.b_fields_over_frames && (!mo.slice_starts.empty() || mo.slice_pct))
      field_usage("--slice-starts and --slice-pct take no --b-fields-over-frames");
    if (mo.slice_pct < 0 || mo.slice_pct > 100) field_usage("--slice-pct must be 0 to 100");
    if (mo.p_layout_given && !mo.p_frames) field_usage("--p-layout wants --p-frames");
    mo.seed = o.seed;
    mo.width = o.width;
    mo.height = o.height;
    mo.frames = o.frames;
    mo.refs = o.refs;
    mo.skip_pct = o.skip_pct;
    mo.intra_pct = o.intra_pct;
    mo.mvd_max = o.mvd_max;
    mo.b_fields = o.b_fields_over_frames;
    mo.bottom_first = o.bottom_first;
    mo.reorder = o.reorder;
    mo.direct = o.direct;
    CabacMbaffWriter g(mo);
    bytes = g.run();
    if (!g.error.empty()) {
      fprintf(stderr, "error: %s\n", g.error.c_str());
      return 1;
    }
  } else if (o.cabac || o.all_kinds) {
    // CABAC field pictures and those with every macroblock kind come from the
    // stream writer's own generator, whose command line keeps --inter and
    // --field apart
    Options so;
    so.seed = o.seed;
    so.width = o.width;
    so.height = o.height;
    so.frames = o.frames;
    so.refs = o.refs;
    so.weights = o.weights;
    so.direct = o.direct;
    so.skip_pct = o.skip_pct;
    so.inter = true;
    so.field = true;
    so.cabac = o.cabac;
    so.t8x8_pps = o.all_kinds;
    Generator g(so);
    bytes = g.run();
  } else if (o.add_weights.empty()) {
    FieldWriter g(o);
    bytes = g.run();
  }
  FILE* f = fopen(o.out.c_str(), "wb");
  if (!f || fwrite(bytes.data(), 1, bytes.size(), f) != bytes.size()) {
    fprintf(stderr, "cannot write %s\n", o.out.c_str());
    return 1;
  }
  fclose(f);
  return 0;
}
