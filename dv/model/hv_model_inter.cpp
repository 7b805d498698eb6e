#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "hv_inter_pred.h"
#include "hv_model.h"
#include "hv_tables.h"

namespace hv {

namespace {

inline int clip3(int lo, int hi, int v) { return v < lo ? lo : v > hi ? hi : v; }
inline int sat_res(int v) { return v < -256 ? -256 : v > 255 ? 255 : v; }
inline int clip1(int v) { return v < 0 ? 0 : v > 255 ? 255 : v; }
inline int dq(int64_t v) { return v < -(1 << 26) ? -(1 << 26) : v > (1 << 26) ? (1 << 26) : (int)v; }

const int kBlkX[16] = {0, 4, 0, 4, 8, 12, 8, 12, 0, 4, 0, 4, 8, 12, 8, 12};
const int kBlkY[16] = {0, 0, 4, 4, 0, 0, 4, 4, 8, 8, 12, 12, 8, 8, 12, 12};
inline int blk_index(int x, int y) { return 8 * (y / 8) + 4 * (x / 8) + 2 * ((y % 8) / 4) + ((x % 8) / 4); }
inline int quadrant(int x, int y) { return 2 * (y / 8) + x / 8; }

// prediction of a partition, bit 0 list 0 and bit 1 list 1
enum { PRED_L0 = 1, PRED_L1 = 2, PRED_BI = 3, PRED_DIRECT = 4 };
enum { P_8X8REF0 = 4, B_DIRECT_16X16 = 0, B_8X8 = 22 };

struct BMbType {
  int partition;
  int pred[2];
};
const BMbType kBMbTypes[23] = {
    {3, {PRED_DIRECT, PRED_DIRECT}},
    {0, {PRED_L0, 0}}, {0, {PRED_L1, 0}}, {0, {PRED_BI, 0}},
    {1, {PRED_L0, PRED_L0}}, {2, {PRED_L0, PRED_L0}}, {1, {PRED_L1, PRED_L1}}, {2, {PRED_L1, PRED_L1}},
    {1, {PRED_L0, PRED_L1}}, {2, {PRED_L0, PRED_L1}}, {1, {PRED_L1, PRED_L0}}, {2, {PRED_L1, PRED_L0}},
    {1, {PRED_L0, PRED_BI}}, {2, {PRED_L0, PRED_BI}}, {1, {PRED_L1, PRED_BI}}, {2, {PRED_L1, PRED_BI}},
    {1, {PRED_BI, PRED_L0}}, {2, {PRED_BI, PRED_L0}}, {1, {PRED_BI, PRED_L1}}, {2, {PRED_BI, PRED_L1}},
    {1, {PRED_BI, PRED_BI}}, {2, {PRED_BI, PRED_BI}},
    {3, {0, 0}},
};

// sub-macroblock shape 0 8x8, 1 8x4, 2 4x8, 3 4x4
struct SubType {
  int pred;
  int shape;
};
const SubType kPSubTypes[4] = {{PRED_L0, 0}, {PRED_L0, 1}, {PRED_L0, 2}, {PRED_L0, 3}};
const SubType kBSubTypes[13] = {{PRED_DIRECT, 0}, {PRED_L0, 0}, {PRED_L1, 0}, {PRED_BI, 0}, {PRED_L0, 1},
                                {PRED_L0, 2},     {PRED_L1, 1}, {PRED_L1, 2}, {PRED_BI, 1}, {PRED_BI, 2},
                                {PRED_L0, 3},     {PRED_L1, 3}, {PRED_BI, 3}};
const int kSubWidth[4] = {8, 8, 4, 4};
const int kSubHeight[4] = {8, 4, 8, 4};
const int kSubCount[4] = {1, 2, 2, 4};

// rectangle of a partition in luma samples
struct Part {
  int x, y, w, h;
  int pred;
  int pred_width;  // predPartWidth
  int shape;       // 0 median only, 1 16x8, 2 8x16
};

const SubType& sub_type(const MbRecord& mb, int i) {
  return mb.kind == MB_B ? kBSubTypes[mb.sub_mb_type[i]] : kPSubTypes[mb.sub_mb_type[i]];
}

int min_positive(int x, int y) { return (x >= 0 && y >= 0) ? std::min(x, y) : std::max(x, y); }

int median(int a, int b, int c) { return std::max(std::min(a, b), std::min(std::max(a, b), c)); }

}  // namespace

bool H264Model::decode_inter_slice(BitReader& br, const JobSlice& s, int first, int limit, int& addr,
                                   std::string& err) {
  int lz = options.max_ue_leading_zeros;
  int qp_pred = s.slice_qp;
  const int skip_kind = s.slice_type == SLICE_B ? MB_B_SKIP : MB_P_SKIP;
  addr = first;

  auto start = [&](MbRecord& mb) {
    int a = mb.addr, x = mb.mb_x, y = mb.mb_y;
    mb = MbRecord();
    mb.addr = a;
    mb.mb_x = x;
    mb.mb_y = y;
    mb.slice_num = s.slice_num;
    mb.first_in_slice = (mb.addr == first);
    mb.deblock_idc = s.deblock_idc;
    mb.alpha_offset_div2 = s.alpha_offset_div2;
    mb.beta_offset_div2 = s.beta_offset_div2;
  };
  auto discard = [&](MbRecord& mb) {
    int a = mb.addr, x = mb.mb_x, y = mb.mb_y;
    mb = MbRecord();
    mb.addr = a;
    mb.mb_x = x;
    mb.mb_y = y;
    return false;
  };

  for (;;) {
    uint32_t run = br.ue(lz);
    if (br.error()) {
      err = "mb_skip_run: bad Exp-Golomb code";
      return false;
    }
    if (run > (uint32_t)(limit - addr)) {
      err = "mb_skip_run past the end of the picture";
      return false;
    }
    bool more = addr + (int)run < limit && (run == 0 || br.more_rbsp_data());
    bool prev_skipped = run > 0;
    for (uint32_t k = 0; k < run; ++k) {
      MbRecord& mb = mbs_[addr];
      start(mb);
      if (mbaff_) {
        // a skipped top macroblock takes the flag that its bottom macroblock codes next
        if (addr % 2 == 1)
          mb.field = mbs_[addr - 1].field;
        else if (k + 1 == run && more)
          mb.field = br.peek(1) != 0;
        else
          mb.field = mbaff_inferred_field(mb);
      }
      mb.kind = skip_kind;
      mb.partition = skip_kind == MB_B_SKIP ? 3 : 0;
      mb.qp_y = qp_pred;
      for (int c = 0; c < 2; ++c) {
        int off = c ? job_->cr_qp_offset : job_->cb_qp_offset;
        mb.qp_c[c] = kChromaQp[clip3(0, 51, mb.qp_y + off)];
      }
      derive_motion(s, mb);
      reconstruct_inter(s, mb);
      mb.decoded = true;
      ++addr;
    }
    if (br.overrun()) {
      err = "read past the end of the NAL unit";
      return false;
    }
    if (!more) break;

    MbRecord& mb = mbs_[addr];
    start(mb);
    if (mbaff_) mb.field = addr % 2 == 0 || prev_skipped ? br.u1() != 0 : mbs_[addr - 1].field;
    uint32_t mb_type = br.ue(lz);
    bool ok = !br.error();
    if (!ok) err = "mb_type: bad Exp-Golomb code";
    int intra_base = s.slice_type == SLICE_B ? 23 : 5;
    if (ok && mb_type > (uint32_t)intra_base + 25) {
      ok = false;
      err = "mb_type out of range";
    }
    if (ok) {
      mb.mb_type = (int)mb_type;
      if ((int)mb_type >= intra_base)
        ok = parse_intra_mb(br, s, mb, (int)mb_type - intra_base, qp_pred, err);
      else
        ok = parse_inter_mb(br, s, mb, (int)mb_type, qp_pred, err);
    }
    if (ok && br.overrun()) {
      ok = false;
      err = "read past the end of the NAL unit";
    }
    if (!ok) return discard(mb);

    if (mb.pcm()) {
      reconstruct_pcm(mb);
    } else if (mb.intra()) {
      reconstruct_intra(mb);
    } else {
      derive_motion(s, mb);
      reconstruct_inter(s, mb);
    }
    mb.decoded = true;
    ++addr;
    if (addr >= limit) break;
    if (!br.more_rbsp_data()) break;
  }
  return true;
}

bool H264Model::parse_inter_mb(BitReader& br, const JobSlice& s, MbRecord& mb, int mb_type, int& qp_pred,
                               std::string& err) {
  const PictureJob& job = *job_;
  int lz = options.max_ue_leading_zeros;
  const bool b_slice = s.slice_type == SLICE_B;
  // a field macroblock of an MBAFF frame indexes the fields of the list
  const int fields = mbaff_ && mb.field ? 2 : 1;
  const int num_ref[2] = {fields * (s.num_ref_l0_minus1 + 1), b_slice ? fields * (s.num_ref_l1_minus1 + 1) : 0};
  mb.kind = b_slice ? MB_B : MB_P;
  for (int l = 0; l < 2; ++l)
    for (int i = 0; i < 4; ++i) mb.ref_idx[l][i] = -1;

  auto read_ref = [&](int l, int& v) {
    int c_max = num_ref[l] - 1;
    if (c_max == 1) {
      v = br.u1() ? 0 : 1;
    } else {
      uint32_t code = br.ue(lz);
      if (br.error() || code > (uint32_t)c_max) {
        err = l ? "ref_idx_l1 out of range" : "ref_idx_l0 out of range";
        return false;
      }
      v = (int)code;
    }
    return true;
  };
  auto check_ref = [&](int l, int v) {
    if (s.ref_list[l][v / fields].valid) return true;
    err = "ref_idx names an invalid reference";
    return false;
  };
  auto read_mvd = [&](int l, int blk, int w, int h) {
    int x = br.se(lz);
    int y = br.se(lz);
    if (br.error() || x < -32768 || x > 32767 || y < -32768 || y > 32767) {
      err = l ? "mvd_l1 out of range" : "mvd_l0 out of range";
      return false;
    }
    for (int yy = 0; yy < h; yy += 4)
      for (int xx = 0; xx < w; xx += 4) {
        int b = blk_index(kBlkX[blk] + xx, kBlkY[blk] + yy);
        mb.mvd[l][b][0] = x;
        mb.mvd[l][b][1] = y;
      }
    return true;
  };

  bool no_sub_below_8x8 = true;
  bool direct16 = b_slice && mb_type == B_DIRECT_16X16;
  if (direct16) {
    mb.partition = 3;
  } else if ((!b_slice && mb_type >= 3) || (b_slice && mb_type == B_8X8)) {
    // sub_mb_pred
    mb.partition = 3;
    for (int i = 0; i < 4; ++i) {
      uint32_t t = br.ue(lz);
      if (br.error() || t > (b_slice ? 12u : 3u)) {
        err = "sub_mb_type out of range";
        return false;
      }
      mb.sub_mb_type[i] = (int)t;
      const SubType& st = sub_type(mb, i);
      if (st.pred == PRED_DIRECT) {
        if (!job.direct_8x8_inference) no_sub_below_8x8 = false;
      } else if (kSubCount[st.shape] > 1) {
        no_sub_below_8x8 = false;
      }
    }
    for (int l = 0; l < 2; ++l)
      for (int i = 0; i < 4; ++i) {
        const SubType& st = sub_type(mb, i);
        if (st.pred == PRED_DIRECT || !(st.pred & (1 << l))) continue;
        int v = 0;
        if (num_ref[l] > 1 && !(!b_slice && mb_type == P_8X8REF0) && !read_ref(l, v)) return false;
        if (!check_ref(l, v)) return false;
        mb.ref_idx[l][i] = v;
      }
    for (int l = 0; l < 2; ++l)
      for (int i = 0; i < 4; ++i) {
        const SubType& st = sub_type(mb, i);
        if (st.pred == PRED_DIRECT || !(st.pred & (1 << l))) continue;
        int w = kSubWidth[st.shape], h = kSubHeight[st.shape];
        for (int j = 0; j < kSubCount[st.shape]; ++j) {
          int x = (i % 2) * 8 + (j * w) % 8, y = (i / 2) * 8 + ((j * w) / 8) * h;
          if (!read_mvd(l, blk_index(x, y), w, h)) return false;
        }
      }
  } else {
    // mb_pred
    int partition, pred[2];
    if (b_slice) {
      partition = kBMbTypes[mb_type].partition;
      pred[0] = kBMbTypes[mb_type].pred[0];
      pred[1] = kBMbTypes[mb_type].pred[1];
    } else {
      partition = mb_type;
      pred[0] = pred[1] = PRED_L0;
    }
    mb.partition = partition;
    int parts = partition == 0 ? 1 : 2;
    // 8x8 blocks of partition i
    auto blocks = [&](int i, int* q) {
      if (partition == 0) {
        q[0] = 0, q[1] = 1, q[2] = 2, q[3] = 3;
        return 4;
      }
      if (partition == 1) {
        q[0] = 2 * i, q[1] = 2 * i + 1;
      } else {
        q[0] = i, q[1] = i + 2;
      }
      return 2;
    };
    for (int l = 0; l < 2; ++l)
      for (int i = 0; i < parts; ++i) {
        if (!(pred[i] & (1 << l))) continue;
        int v = 0;
        if (num_ref[l] > 1 && !read_ref(l, v)) return false;
        if (!check_ref(l, v)) return false;
        int q[4], n = blocks(i, q);
        for (int k = 0; k < n; ++k) mb.ref_idx[l][q[k]] = v;
      }
    for (int l = 0; l < 2; ++l)
      for (int i = 0; i < parts; ++i) {
        if (!(pred[i] & (1 << l))) continue;
        int w = partition == 2 ? 8 : 16, h = partition == 1 ? 8 : 16;
        int x = partition == 2 ? 8 * i : 0, y = partition == 1 ? 8 * i : 0;
        if (!read_mvd(l, blk_index(x, y), w, h)) return false;
      }
  }

  // coded_block_pattern and transform size
  uint32_t code = br.ue(lz);
  bool chroma = job.chroma == 1 || job.chroma == 2;
  uint32_t max_code = chroma ? 47 : 15;
  if (br.error() || code > max_code) {
    err = "coded_block_pattern out of range";
    return false;
  }
  int cbp = chroma ? kCbpInter420[code] : kCbpInterMono[code];
  int cbp_luma = cbp % 16, cbp_chroma = cbp / 16;
  mb.cbp = cbp;
  if (cbp_luma > 0 && job.transform_8x8_mode && no_sub_below_8x8 && (!direct16 || job.direct_8x8_inference))
    mb.transform_8x8 = br.u1() != 0;

  mb.qp_y = qp_pred;
  if (cbp_luma > 0 || cbp_chroma > 0) {
    int d = br.se(lz);
    if (br.error() || d < -26 || d > 25) {
      err = "mb_qp_delta out of range";
      return false;
    }
    mb.mb_qp_delta = d;
    mb.qp_y = (qp_pred + d + 52) % 52;
  }
  qp_pred = mb.qp_y;
  for (int c = 0; c < 2; ++c) {
    int off = c ? job.cr_qp_offset : job.cb_qp_offset;
    mb.qp_c[c] = kChromaQp[clip3(0, 51, mb.qp_y + off)];
  }
  return parse_residual_cavlc(br, mb, false, cbp_luma, cbp_chroma, err);
}

void H264Model::derive_motion(const JobSlice& s, MbRecord& mb) {
  const PictureJob& job = *job_;
  uint32_t done = 0;  // 4x4 blocks of this macroblock with final motion

  struct Neighbour {
    bool available;
    int ref_idx;
    int mv[2];
  };
  auto neighbour = [&](int l, int xN, int yN) {
    Neighbour n{false, -1, {0, 0}};
    int xW, yW;
    int a = mb_neighbour(mb, xN, yN, 16, 16, xW, yW);
    if (a < 0) return n;
    int b = blk_index(xW, yW);
    if (a == mb.addr && !((done >> b) & 1)) return n;
    const MbRecord& m = a == mb.addr ? mb : mbs_[a];
    n.available = true;
    if (m.intra()) return n;
    n.ref_idx = m.ref_idx[l][quadrant(xW, yW)];
    if (n.ref_idx >= 0) {
      n.mv[0] = m.mv[l][b][0];
      n.mv[1] = m.mv[l][b][1];
      // frame and field neighbours in MBAFF frames, clause 8.4.1.3.1
      if (mbaff_ && m.field != mb.field) {
        if (mb.field) {
          n.mv[1] /= 2;
          n.ref_idx *= 2;
        } else {
          n.mv[1] *= 2;
          n.ref_idx >>= 1;
        }
      }
    }
    return n;
  };
  auto abc = [&](int l, int x, int y, int pred_width, Neighbour* n) {
    n[0] = neighbour(l, x - 1, y);
    n[1] = neighbour(l, x, y - 1);
    n[2] = neighbour(l, x + pred_width, y - 1);
    if (!n[2].available) n[2] = neighbour(l, x - 1, y - 1);
  };

  // clause 8.4.1.3
  auto predict = [&](int l, const Part& p, int ref_idx, int* mvp) {
    Neighbour n[3];
    abc(l, p.x, p.y, p.pred_width, n);
    const Neighbour* pick = nullptr;
    if (p.shape == 1) pick = p.y == 0 ? &n[1] : &n[0];
    if (p.shape == 2) pick = p.x == 0 ? &n[0] : &n[2];
    if (pick && pick->ref_idx == ref_idx) {
      mvp[0] = pick->mv[0];
      mvp[1] = pick->mv[1];
      return;
    }
    if (!n[1].available && !n[2].available && n[0].available) n[1] = n[2] = n[0];
    int matches = 0, match = 0;
    for (int k = 0; k < 3; ++k)
      if (n[k].ref_idx == ref_idx) {
        ++matches;
        match = k;
      }
    if (matches == 1) {
      mvp[0] = n[match].mv[0];
      mvp[1] = n[match].mv[1];
      return;
    }
    for (int c = 0; c < 2; ++c) mvp[c] = median(n[0].mv[c], n[1].mv[c], n[2].mv[c]);
  };

  const bool field_mb = mbaff_ && mb.field;
  auto set_block = [&](int b, int l, int ref_idx, int mvx, int mvy) {
    mb.mv[l][b][0] = ref_idx >= 0 ? mvx : 0;
    mb.mv[l][b][1] = ref_idx >= 0 ? mvy : 0;
    if (ref_idx < 0)
      mb.ref_pic[l][b] = -1;
    else if (field_mb)
      mb.ref_pic[l][b] = s.ref_list[l][ref_idx >> 1].dpb | (((ref_idx & 1) ^ (mb.mb_y & 1) ? 2 : 1) << 5);
    else if (job.field())
      mb.ref_pic[l][b] = s.ref_list[l][ref_idx].dpb | (s.ref_list[l][ref_idx].parity << 5);
    else
      mb.ref_pic[l][b] = s.ref_list[l][ref_idx].dpb;
  };
  auto finish_part = [&](const Part& p) {
    for (int y = p.y; y < p.y + p.h; y += 4)
      for (int x = p.x; x < p.x + p.w; x += 4) done |= 1u << blk_index(x, y);
  };
  auto inter_part = [&](const Part& p) {
    int q = quadrant(p.x, p.y);
    for (int l = 0; l < 2; ++l) {
      int ref_idx = (p.pred & (1 << l)) ? mb.ref_idx[l][q] : -1;
      int mvp[2] = {0, 0};
      if (ref_idx >= 0) predict(l, p, ref_idx, mvp);
      int b0 = blk_index(p.x, p.y);
      for (int y = p.y; y < p.y + p.h; y += 4)
        for (int x = p.x; x < p.x + p.w; x += 4)
          set_block(blk_index(x, y), l, ref_idx, mvp[0] + mb.mvd[l][b0][0], mvp[1] + mb.mvd[l][b0][1]);
    }
    finish_part(p);
  };

  // co-located motion of 4x4 block b, clause 8.4.1.2.1
  const RefEntry& col_ref = s.ref_list[1][0];
  const std::vector<MbMotion>* col_store = nullptr;
  if (s.slice_type == SLICE_B && col_ref.valid && col_ref.dpb < job.n_dpb &&
      motion_[col_ref.dpb].size() == (size_t)W_ * job.height_mbs)
    col_store = &motion_[col_ref.dpb];
  // col_field is set when the co-located macroblock is a field macroblock of an MBAFF frame
  bool col_field = false;
  auto colocated = [&](int b, int* mv_col, int& ref_idx_col, uint8_t& ref_col) {
    int cb = job.direct_8x8_inference ? 5 * quadrant(kBlkX[b], kBlkY[b]) : b;
    int cq = quadrant(kBlkX[cb], kBlkY[cb]);
    mv_col[0] = mv_col[1] = 0;
    ref_idx_col = -1;
    ref_col = 0;
    col_field = false;
    if (!col_store) return;
    // The store holds a field macroblock in the frame row of its pair that
    // matches its parity. Frame and field macroblocks meet as in clause
    // 8.4.1.2.1, where direct_8x8_inference_flag is 1 in every interlaced stream.
    int x8 = cq % 2, y8 = cq / 2;
    int pos = mb.mb_y * W_ + mb.mb_x;
    if (job.field()) {
      int top_pos = 2 * mb.mb_y * W_ + mb.mb_x;
      if (motion_fields_[col_ref.dpb]) {
        pos = top_pos + (col_ref.parity == 2) * W_;
      } else if ((*col_store)[top_pos].field) {
        pos = top_pos + job.bottom() * W_;
      } else {
        pos = top_pos + y8 * W_;
        cq = 2 * y8 + x8;
        cb = blk_index(12 * x8, 8 * y8);
      }
    } else {
      int top_pos = (mb.mb_y & ~1) * W_ + mb.mb_x;
      bool col_pair_field = (*col_store)[top_pos].field;
      if (!field_mb && col_pair_field) {
        int parity = std::abs(col_ref.poc_top - job.poc) >= std::abs(col_ref.poc_bottom - job.poc) ? 1 : 0;
        pos = top_pos + parity * W_;
        cq = (mb.mb_y & 1) * 2 + x8;
        cb = blk_index(12 * x8, 4 * ((mb.mb_y & 1) * 2 + y8));
      } else if (field_mb && !col_pair_field) {
        pos = top_pos + y8 * W_;
        cq = 2 * y8 + x8;
        cb = blk_index(12 * x8, 8 * y8);
      }
    }
    const MbMotion& m = (*col_store)[pos];
    if (m.intra) return;
    col_field = m.field;
    int l = m.ref_idx[0][cq] < 0 ? 1 : 0;
    mv_col[0] = m.mv[l][cb][0];
    mv_col[1] = m.mv[l][cb][1];
    ref_idx_col = m.ref_idx[l][cq];
    ref_col = m.ref[l][cq];
  };

  // spatial direct references and vectors of the whole macroblock, clause 8.4.1.2.2
  int spatial_ref[2] = {-1, -1}, spatial_mv[2][2] = {{0, 0}, {0, 0}};
  bool spatial_done = false;
  auto spatial_setup = [&]() {
    if (spatial_done) return;
    spatial_done = true;
    Neighbour n[2][3];
    for (int l = 0; l < 2; ++l) {
      abc(l, 0, 0, 16, n[l]);
      spatial_ref[l] = min_positive(n[l][0].ref_idx, min_positive(n[l][1].ref_idx, n[l][2].ref_idx));
    }
    if (spatial_ref[0] < 0 && spatial_ref[1] < 0) {
      spatial_ref[0] = spatial_ref[1] = 0;
      return;
    }
    Part whole{0, 0, 16, 16, 0, 16, 0};
    for (int l = 0; l < 2; ++l)
      if (spatial_ref[l] >= 0) predict(l, whole, spatial_ref[l], spatial_mv[l]);
  };

  auto direct_quadrant = [&](int q) {
    int x0 = (q % 2) * 8, y0 = (q / 2) * 8;
    if (s.direct_spatial) {
      spatial_setup();
      for (int l = 0; l < 2; ++l) mb.ref_idx[l][q] = spatial_ref[l];
      for (int k = 0; k < 4; ++k) {
        int b = blk_index(x0 + (k % 2) * 4, y0 + (k / 2) * 4);
        int mv_col[2], ref_idx_col;
        uint8_t ref_col;
        colocated(b, mv_col, ref_idx_col, ref_col);
        bool col_zero = !col_ref.long_term && ref_idx_col == 0 && std::abs(mv_col[0]) <= 1 && std::abs(mv_col[1]) <= 1;
        for (int l = 0; l < 2; ++l) {
          int r = spatial_ref[l];
          bool zero = r == 0 && col_zero;
          set_block(b, l, r, zero ? 0 : spatial_mv[l][0], zero ? 0 : spatial_mv[l][1]);
        }
      }
    } else {
      // temporal direct, clause 8.4.1.2.3
      const int n0 = s.num_ref_l0_minus1 + 1;
      const int parity = mb.mb_y & 1;
      for (int k = 0; k < 4; ++k) {
        int b = blk_index(x0 + (k % 2) * 4, y0 + (k / 2) * 4);
        int mv_col[2], ref_idx_col;
        uint8_t ref_col;
        colocated(b, mv_col, ref_idx_col, ref_col);
        int ref0 = 0;
        if (ref_idx_col >= 0 && job.field()) {
          // the same field, or the field of a frame with the parity of this picture
          int want = col_field ? (ref_col >> 5) & 1 : job.bottom();
          for (int i = 0; i < n0; ++i)
            if (s.ref_list[0][i].valid && s.ref_list[0][i].dpb == (ref_col & 31) && (s.ref_list[0][i].parity == 2) == want) {
              ref0 = i;
              break;
            }
        } else if (ref_idx_col >= 0 && field_mb) {
          // the lowest field index of the same field, or of the same-parity field of a frame
          int want = col_field ? (ref_col >> 5) & 1 : parity;
          for (int i = 0; i < 2 * n0; ++i)
            if (s.ref_list[0][i >> 1].valid && s.ref_list[0][i >> 1].dpb == (ref_col & 31) && ((i & 1) ^ parity) == want) {
              ref0 = i;
              break;
            }
        } else if (ref_idx_col >= 0) {
          // the co-located map holds the lowest list 0 index of each DPB buffer
          for (int i = 0; i < n0; ++i)
            if (s.ref_list[0][i].valid && s.ref_list[0][i].dpb == (ref_col & 31)) {
              ref0 = i;
              break;
            }
        }
        bool cur_field = field_mb || job.field();
        if (col_field != cur_field && ref_idx_col >= 0) mv_col[1] = cur_field ? mv_col[1] / 2 : mv_col[1] * 2;
        mb.ref_idx[0][q] = ref0;
        mb.ref_idx[1][q] = 0;
        const RefEntry& pic0 = s.ref_list[0][field_mb ? ref0 >> 1 : ref0];
        int poc0 = pic0.poc, poc1 = col_ref.poc, poc = job.poc;
        if (field_mb) {
          poc0 = ((ref0 & 1) ^ parity) ? pic0.poc_bottom : pic0.poc_top;
          poc1 = parity ? col_ref.poc_bottom : col_ref.poc_top;
          poc = parity ? job.poc_bottom : job.poc_top;
        }
        int td = clip3(-128, 127, poc1 - poc0);
        int mv0[2], mv1[2];
        if (pic0.long_term || td == 0) {
          mv0[0] = mv_col[0], mv0[1] = mv_col[1];
          mv1[0] = mv1[1] = 0;
        } else {
          int tb = clip3(-128, 127, poc - poc0);
          int tx = (16384 + std::abs(td / 2)) / td;
          int dsf = clip3(-1024, 1023, (tb * tx + 32) >> 6);
          for (int c = 0; c < 2; ++c) {
            mv0[c] = (dsf * mv_col[c] + 128) >> 8;
            mv1[c] = mv0[c] - mv_col[c];
          }
        }
        set_block(b, 0, ref0, mv0[0], mv0[1]);
        set_block(b, 1, 0, mv1[0], mv1[1]);
      }
    }
    finish_part(Part{x0, y0, 8, 8, 0, 16, 0});
  };

  switch (mb.kind) {
    case MB_P_SKIP: {
      // clause 8.4.1.1
      for (int i = 0; i < 4; ++i) {
        mb.ref_idx[0][i] = 0;
        mb.ref_idx[1][i] = -1;
      }
      Neighbour a = neighbour(0, -1, 0), b = neighbour(0, 0, -1);
      int mvp[2] = {0, 0};
      bool zero = !a.available || !b.available || (a.ref_idx == 0 && a.mv[0] == 0 && a.mv[1] == 0) ||
                  (b.ref_idx == 0 && b.mv[0] == 0 && b.mv[1] == 0);
      if (!zero) predict(0, Part{0, 0, 16, 16, PRED_L0, 16, 0}, 0, mvp);
      for (int k = 0; k < 16; ++k) {
        set_block(k, 0, 0, mvp[0], mvp[1]);
        set_block(k, 1, -1, 0, 0);
      }
      break;
    }
    case MB_B_SKIP:
      for (int q = 0; q < 4; ++q) direct_quadrant(q);
      break;
    case MB_P:
    case MB_B: {
      bool b_slice = mb.kind == MB_B;
      if (b_slice && mb.mb_type == B_DIRECT_16X16) {
        for (int q = 0; q < 4; ++q) direct_quadrant(q);
      } else if (mb.partition == 3) {
        for (int q = 0; q < 4; ++q) {
          const SubType& st = sub_type(mb, q);
          if (st.pred == PRED_DIRECT) {
            direct_quadrant(q);
            continue;
          }
          int w = kSubWidth[st.shape], h = kSubHeight[st.shape];
          for (int j = 0; j < kSubCount[st.shape]; ++j) {
            int x = (q % 2) * 8 + (j * w) % 8, y = (q / 2) * 8 + ((j * w) / 8) * h;
            inter_part(Part{x, y, w, h, st.pred, w, 0});
          }
        }
      } else {
        int pred[2] = {PRED_L0, PRED_L0};
        if (b_slice) {
          pred[0] = kBMbTypes[mb.mb_type].pred[0];
          pred[1] = kBMbTypes[mb.mb_type].pred[1];
        }
        if (mb.partition == 0) {
          inter_part(Part{0, 0, 16, 16, pred[0], 16, 0});
        } else if (mb.partition == 1) {
          inter_part(Part{0, 0, 16, 8, pred[0], 16, 1});
          inter_part(Part{0, 8, 16, 8, pred[1], 16, 1});
        } else {
          inter_part(Part{0, 0, 8, 16, pred[0], 8, 2});
          inter_part(Part{8, 0, 8, 16, pred[1], 8, 2});
        }
      }
      break;
    }
    default:
      break;
  }
}

void H264Model::reconstruct_inter(const JobSlice& s, MbRecord& mb) {
  const PictureJob& job = *job_;
  // a field macroblock of an MBAFF frame predicts from fields, in field coordinates
  const bool field_mb = mbaff_ && mb.field;
  const int parity = mb.mb_y & 1;
  const int x0 = mb.mb_x * 16, y0 = field_mb ? (mb.mb_y & ~1) * 8 : mb.mb_y * 16;
  const int cur_poc = !field_mb ? job.poc : parity ? job.poc_bottom : job.poc_top;
  auto ref_parity = [&](int ref_idx) { return (ref_idx & 1) ^ parity; };
  auto ref_poc = [&](const RefEntry& e, int ref_idx) {
    if (!field_mb) return e.poc;
    return ref_parity(ref_idx) ? e.poc_bottom : e.poc_top;
  };
  uint8_t pred_y[256], pred_c[2][64];

  // weights of a block, clause 8.4.2.3
  auto weights = [&](int ref0, int ref1, int plane, PredWeights& wt) {
    wt = PredWeights{false, 0, 1, 1, 0, 0};
    if (s.explicit_weights) {
      wt.weighted = true;
      wt.log_wd = plane == 0 ? s.luma_log2_weight_denom : s.chroma_log2_weight_denom;
      for (int l = 0; l < 2; ++l) {
        int r = l ? ref1 : ref0;
        if (r < 0) continue;
        const WeightEntry& e = s.weights[l][field_mb ? r >> 1 : r];
        int w = plane == 0 ? e.luma_weight : e.chroma_weight[plane - 1];
        int o = plane == 0 ? e.luma_offset : e.chroma_offset[plane - 1];
        (l ? wt.w1 : wt.w0) = w;
        (l ? wt.o1 : wt.o0) = o;
      }
    } else if (s.slice_type == SLICE_B && job.weighted_bipred_idc == 2 && ref0 >= 0 && ref1 >= 0) {
      const RefEntry& pic0 = s.ref_list[0][field_mb ? ref0 >> 1 : ref0];
      const RefEntry& pic1 = s.ref_list[1][field_mb ? ref1 >> 1 : ref1];
      wt.weighted = true;
      wt.log_wd = 5;
      wt.w0 = wt.w1 = 32;
      int td = clip3(-128, 127, ref_poc(pic1, ref1) - ref_poc(pic0, ref0));
      if (td != 0 && !pic0.long_term && !pic1.long_term) {
        int tb = clip3(-128, 127, cur_poc - ref_poc(pic0, ref0));
        int tx = (16384 + std::abs(td / 2)) / td;
        int dsf = clip3(-1024, 1023, (tb * tx + 32) >> 6);
        if ((dsf >> 2) >= -64 && (dsf >> 2) <= 128) {
          wt.w0 = 64 - (dsf >> 2);
          wt.w1 = dsf >> 2;
        }
      }
    }
  };

  // Samples outside the reference repeat its edge. A buffer that holds no
  // frame of this size reads as 128, and so does a DPB index not below
  // N_DPB, which also completes the picture with FENCE_ERROR.
  auto predict_block = [&](int bx, int by, int w, int h) {
    int b = blk_index(bx, by), q = quadrant(bx, by);
    int ref[2] = {mb.ref_idx[0][q], mb.ref_idx[1][q]};
    uint8_t luma[2][256], cb[2][64], cr[2][64];
    for (int l = 0; l < 2; ++l) {
      if (ref[l] < 0) continue;
      const RefEntry& e = s.ref_list[l][field_mb ? ref[l] >> 1 : ref[l]];
      const bool assigned = e.dpb < job.n_dpb;
      fence_ |= !assigned;
      const Frame& frame = dpb_[assigned ? e.dpb : 0];
      bool present = assigned && frame.width == job.width_mbs * 16 && frame.height == job.height_mbs * 16;
      int field_parity = field_mb ? ref_parity(ref[l]) : e.parity == 2;
      bool field_ref = field_mb || job.field();
      const Frame& f = field_ref && present ? reference_field(e.dpb, field_parity) : frame;
      int mvx = mb.mv[l][b][0], mvy = mb.mv[l][b][1];
      // chroma offset between fields of opposite parity, clause 8.4.1.4
      int cur_parity = field_mb ? parity : job.bottom();
      int cmvy = mvy;
      if (field_ref && field_parity != cur_parity) cmvy += cur_parity ? 2 : -2;

      int fx = mvx & 3, fy = mvy & 3;
      int rx = x0 + bx + (mvx >> 2) - (fx ? 2 : 0), ry = y0 + by + (mvy >> 2) - (fy ? 2 : 0);
      int rw = w + (fx ? 5 : 0), rh = h + (fy ? 5 : 0);
      uint8_t rect[21 * 21];
      for (int y = 0; y < rh; ++y)
        for (int x = 0; x < rw; ++x)
          rect[y * rw + x] = present ? f.y[clip3(0, f.height - 1, ry + y) * f.width + clip3(0, f.width - 1, rx + x)] : 128;
      pred_luma_rect(rect, rw, w, h, fx, fy, luma[l]);

      int cw = w / 2, ch = h / 2;
      int cfx = mvx & 7, cfy = cmvy & 7;
      int cx = (x0 + bx) / 2 + (mvx >> 3), cy = (y0 + by) / 2 + (cmvy >> 3);
      int pairs = cw + (cfx ? 1 : 0), rows = ch + (cfy ? 1 : 0);
      uint8_t crect[2 * 9 * 9];
      for (int y = 0; y < rows; ++y)
        for (int x = 0; x < pairs; ++x) {
          int off = clip3(0, f.cheight - 1, cy + y) * f.cwidth + clip3(0, f.cwidth - 1, cx + x);
          crect[y * 2 * pairs + 2 * x] = present ? f.cb[off] : 128;
          crect[y * 2 * pairs + 2 * x + 1] = present ? f.cr[off] : 128;
        }
      pred_chroma_rect(crect, 2 * pairs, cw, ch, cfx, cfy, cb[l], cr[l]);
    }

    uint8_t out[256];
    PredWeights wt;
    weights(ref[0], ref[1], 0, wt);
    weight_samples(luma[0], luma[1], w * h, ref[0] >= 0, ref[1] >= 0, wt, out);
    for (int y = 0; y < h; ++y) memcpy(&pred_y[(by + y) * 16 + bx], &out[y * w], w);
    for (int c = 0; c < 2; ++c) {
      weights(ref[0], ref[1], 1 + c, wt);
      weight_samples(c ? cr[0] : cb[0], c ? cr[1] : cb[1], w * h / 4, ref[0] >= 0, ref[1] >= 0, wt, out);
      for (int y = 0; y < h / 2; ++y) memcpy(&pred_c[c][(by / 2 + y) * 8 + bx / 2], &out[y * w / 2], w / 2);
    }
  };

  // blocks that share their motion are predicted together
  auto same = [&](int a, int b) {
    for (int l = 0; l < 2; ++l) {
      if (mb.ref_idx[l][a / 4] != mb.ref_idx[l][b / 4]) return false;
      if (mb.mv[l][a][0] != mb.mv[l][b][0] || mb.mv[l][a][1] != mb.mv[l][b][1]) return false;
    }
    return true;
  };
  bool whole = true;
  for (int b = 1; b < 16; ++b) whole = whole && same(0, b);
  if (whole) {
    predict_block(0, 0, 16, 16);
  } else {
    for (int q = 0; q < 4; ++q) {
      int qx = (q % 2) * 8, qy = (q / 2) * 8;
      if (same(4 * q, 4 * q + 1) && same(4 * q, 4 * q + 2) && same(4 * q, 4 * q + 3)) {
        predict_block(qx, qy, 8, 8);
      } else {
        for (int k = 0; k < 4; ++k) predict_block(qx + (k % 2) * 4, qy + (k / 2) * 4, 4, 4);
      }
    }
  }

  // luma residual with the inter lists
  int qP = mb.qp_y;
  int rr[256] = {};
  int d[64], r[64];
  for (int q = 0; q < 4; ++q) {
    if (mb.transform_8x8) {
      int c8[64];
      bool any = false;
      for (int k4 = 0; k4 < 4; ++k4)
        for (int k = 0; k < 16; ++k) {
          int yy = (k4 / 2) * 4 + k / 4, xx = (k4 % 2) * 4 + k % 4;
          c8[yy * 8 + xx] = mb.coef[q * 4 + k4][k];
          any |= c8[yy * 8 + xx] != 0;
        }
      if (!any) continue;
      const int* ls = ls8_[1][qP % 6];
      for (int k = 0; k < 64; ++k) {
        if (qP >= 36)
          d[k] = dq((int64_t)c8[k] * ls[k] * (1 << (qP / 6 - 6)));
        else
          d[k] = (c8[k] * ls[k] + (1 << (5 - qP / 6))) >> (6 - qP / 6);
      }
      idct8x8(d, r);
      for (int k = 0; k < 64; ++k) rr[((q / 2) * 8 + k / 8) * 16 + (q % 2) * 8 + k % 8] = r[k];
      mb.res_sent |= 0xfu << (q * 4);
    } else {
      for (int k4 = 0; k4 < 4; ++k4) {
        int b = q * 4 + k4;
        const int16_t* c = mb.coef[b];
        bool any = false;
        for (int k = 0; k < 16; ++k) any |= c[k] != 0;
        if (!any) continue;
        const int* ls = ls4_[3][qP % 6];
        for (int k = 0; k < 16; ++k) {
          if (qP >= 24)
            d[k] = dq((int64_t)c[k] * ls[k] * (1 << (qP / 6 - 4)));
          else
            d[k] = (c[k] * ls[k] + (1 << (3 - qP / 6))) >> (4 - qP / 6);
        }
        idct4x4(d, r);
        for (int k = 0; k < 16; ++k) rr[(kBlkY[b] + k / 4) * 16 + kBlkX[b] + k % 4] = r[k];
        mb.res_sent |= 1u << b;
      }
    }
  }
  for (int y = 0; y < 16; ++y)
    for (int x = 0; x < 16; ++x) {
      int v = clip1(pred_y[y * 16 + x] + rr[y * 16 + x]);
      Ymb(mb, x, y) = (uint8_t)v;
      int b = blk_index(x, y), k = (y % 4) * 4 + x % 4;
      mb.res[b][k] = (int16_t)sat_res(rr[y * 16 + x]);
      mb.pix[b][k] = (uint8_t)v;
    }

  // chroma residual
  for (int c = 0; c < 2; ++c) {
    int crr[64] = {};
    if (job.chroma != 0) {
      int qPc = mb.qp_c[c];
      int list = 4 + c;
      const int16_t* dc = mb.coef[BLK_CB_DC + c];
      int f[4] = {dc[0] + dc[1] + dc[2] + dc[3], dc[0] - dc[1] + dc[2] - dc[3], dc[0] + dc[1] - dc[2] - dc[3],
                  dc[0] - dc[1] - dc[2] + dc[3]};
      int dcC[4];
      for (int k = 0; k < 4; ++k) dcC[k] = dq(((int64_t)f[k] * ls4_[list][qPc % 6][0] * (1 << (qPc / 6))) >> 5);
      for (int b = 0; b < 4; ++b) {
        int cc[16];
        bool any = false;
        for (int k = 0; k < 16; ++k) cc[k] = mb.coef[BLK_CB_AC + 4 * c + b][k];
        cc[0] = dcC[b];
        for (int k = 0; k < 16; ++k) any |= cc[k] != 0;
        if (!any) continue;
        const int* ls = ls4_[list][qPc % 6];
        d[0] = cc[0];
        for (int k = 1; k < 16; ++k) {
          if (qPc >= 24)
            d[k] = dq((int64_t)cc[k] * ls[k] * (1 << (qPc / 6 - 4)));
          else
            d[k] = (cc[k] * ls[k] + (1 << (3 - qPc / 6))) >> (4 - qPc / 6);
        }
        idct4x4(d, r);
        for (int k = 0; k < 16; ++k) crr[((b / 2) * 4 + k / 4) * 8 + (b % 2) * 4 + k % 4] = r[k];
        mb.res_sent |= 1u << (BLK_CB + 4 * c + b);
      }
    }
    for (int y = 0; y < 8; ++y)
      for (int x = 0; x < 8; ++x) {
        int v = job.chroma == 0 ? 128 : clip1(pred_c[c][y * 8 + x] + crr[y * 8 + x]);
        Cmb(mb, c, x, y) = (uint8_t)v;
        int b = 2 * (y / 4) + x / 4, k = (y % 4) * 4 + x % 4;
        mb.res[BLK_CB + 4 * c + b][k] = (int16_t)sat_res(crr[y * 8 + x]);
        mb.pix[BLK_CB + 4 * c + b][k] = (uint8_t)v;
      }
  }
}

// bS of the four 4-sample segments of an edge between inter macroblocks,
// clause 8.7.2.1 for frames
void H264Model::inter_edge_bs(const MbRecord& p, const MbRecord& q, int edge, bool vertical, int* bs) const {
  for (int k = 0; k < 4; ++k) {
    int qx = vertical ? edge * 4 : k * 4, qy = vertical ? k * 4 : edge * 4;
    int px = vertical ? (edge ? qx - 4 : 12) : qx, py = vertical ? qy : (edge ? qy - 4 : 12);
    int bq = blk_index(qx, qy), bp = blk_index(px, py);
    if (((p.luma_nz >> bp) & 1) || ((q.luma_nz >> bq) & 1)) {
      bs[k] = 2;
      continue;
    }
    // vertical vectors of a field picture are in field samples
    const int mvy_limit = job_->field() ? 2 : 4;
    auto far = [&](const int* a, const int* b) {
      return std::abs(a[0] - b[0]) >= 4 || std::abs(a[1] - b[1]) >= mvy_limit;
    };
    int p0 = p.ref_pic[0][bp], p1 = p.ref_pic[1][bp], q0 = q.ref_pic[0][bq], q1 = q.ref_pic[1][bq];
    int np = (p0 >= 0) + (p1 >= 0), nq = (q0 >= 0) + (q1 >= 0);
    int v = 0;
    if (np != nq) {
      v = 1;
    } else if (np == 1) {
      int lp = p0 >= 0 ? 0 : 1, lq = q0 >= 0 ? 0 : 1;
      v = p.ref_pic[lp][bp] != q.ref_pic[lq][bq] || far(p.mv[lp][bp], q.mv[lq][bq]);
    } else if (np == 2) {
      if (!((p0 == q0 && p1 == q1) || (p0 == q1 && p1 == q0))) {
        v = 1;
      } else if (p0 != p1) {
        if (p0 == q0)
          v = far(p.mv[0][bp], q.mv[0][bq]) || far(p.mv[1][bp], q.mv[1][bq]);
        else
          v = far(p.mv[0][bp], q.mv[1][bq]) || far(p.mv[1][bp], q.mv[0][bq]);
      } else {
        v = (far(p.mv[0][bp], q.mv[0][bq]) || far(p.mv[1][bp], q.mv[1][bq])) &&
            (far(p.mv[0][bp], q.mv[1][bq]) || far(p.mv[1][bp], q.mv[0][bq]));
      }
    }
    bs[k] = v;
  }
}

// Reference pictures keep their motion for the direct modes of later
// pictures, by position in the frame. A field picture's macroblock takes the
// frame row of its pair that matches its parity, as in an MBAFF field pair,
// and the two fields of a frame fill the store together.
void H264Model::store_motion() {
  const PictureJob& job = *job_;
  const int dpb = job.target_dpb;
  std::vector<MbMotion>& store = motion_[dpb];
  if (!job.reference) {
    store.clear();
    return;
  }
  const size_t frame_mbs = (size_t)W_ * job.height_mbs;
  const int parity_bit = job.field() ? (job.bottom() ? 2 : 1) : 0;
  bool keep = job.field() && motion_fields_[dpb] && store.size() == frame_mbs && motion_parities_[dpb] == (3 ^ parity_bit);
  if (!keep) {
    store.assign(frame_mbs, MbMotion());
    motion_parities_[dpb] = 0;
  }
  motion_fields_[dpb] = job.field();
  motion_parities_[dpb] |= parity_bit;
  for (size_t a = 0; a < mbs_.size(); ++a) {
    const MbRecord& mb = mbs_[a];
    int row = job.field() ? 2 * mb.mb_y + job.bottom() : mb.mb_y;
    MbMotion& m = store[row * W_ + mb.mb_x];
    m = MbMotion();
    m.field = mb.field || job.field();
    m.field_pic = job.field();
    m.intra = mb.intra();
    if (m.intra) continue;
    const JobSlice* s = nullptr;
    for (const JobSlice& js : job.slices)
      if (js.slice_num == mb.slice_num) s = &js;
    for (int l = 0; l < 2; ++l) {
      for (int b = 0; b < 16; ++b) {
        m.mv[l][b][0] = (int16_t)mb.mv[l][b][0];
        m.mv[l][b][1] = (int16_t)mb.mv[l][b][1];
      }
      for (int q = 0; q < 4; ++q) {
        int r = mb.ref_idx[l][q];
        m.ref_idx[l][q] = (int8_t)r;
        if (r < 0 || !s) continue;
        bool field_mb = mbaff_ && mb.field;
        const RefEntry& e = s->ref_list[l][field_mb ? r >> 1 : r];
        bool bottom = field_mb ? ((r & 1) ^ (mb.mb_y & 1)) != 0 : e.parity == 2;
        m.ref[l][q] = (uint8_t)((e.dpb & 31) | (bottom << 5) | (e.long_term << 6) | 0x80);
      }
    }
  }
}

void motion_store_bytes(const MbMotion& m, uint8_t* out) {
  memset(out, 0, 148);
  for (int l = 0; l < 2; ++l) {
    for (int b = 0; b < 16; ++b)
      for (int c = 0; c < 2; ++c) {
        uint16_t v = (uint16_t)m.mv[l][b][c];
        out[64 * l + 4 * b + 2 * c] = (uint8_t)v;
        out[64 * l + 4 * b + 2 * c + 1] = (uint8_t)(v >> 8);
      }
    for (int q = 0; q < 4; ++q) {
      out[128 + 4 * l + q] = m.ref[l][q];
      out[140 + 4 * l + q] = m.ref_idx[l][q] < 0 ? 255 : (uint8_t)m.ref_idx[l][q];
    }
  }
  out[136] = (uint8_t)((m.intra ? 1 : 0) | (m.field ? 2 : 0) | (m.field_pic ? 4 : 0));
}

MbMotion motion_from_bytes(const uint8_t* in) {
  MbMotion m;
  m.intra = in[136] & 1;
  m.field = (in[136] >> 1) & 1;
  m.field_pic = (in[136] >> 2) & 1;
  if (m.intra) return m;
  for (int l = 0; l < 2; ++l) {
    for (int b = 0; b < 16; ++b)
      for (int c = 0; c < 2; ++c)
        m.mv[l][b][c] = (int16_t)(in[64 * l + 4 * b + 2 * c] | (in[64 * l + 4 * b + 2 * c + 1] << 8));
    for (int q = 0; q < 4; ++q) {
      m.ref[l][q] = in[128 + 4 * l + q];
      const uint8_t index = in[140 + 4 * l + q];
      m.ref_idx[l][q] = index == 255 ? -1 : (int8_t)index;
    }
  }
  return m;
}

void H264Model::load_motion(int i, const std::vector<MbMotion>& store, bool fields, int parities) {
  motion_[i] = store;
  motion_fields_[i] = fields;
  motion_parities_[i] = parities;
}

std::string format_motion(const MbRecord& m) {
  std::string out;
  char b[64];
  snprintf(b, sizeof b, " part %d sub %d,%d,%d,%d", m.partition, m.sub_mb_type[0], m.sub_mb_type[1], m.sub_mb_type[2],
           m.sub_mb_type[3]);
  out += b;
  for (int l = 0; l < 2; ++l) {
    snprintf(b, sizeof b, " ref%d %d,%d,%d,%d", l, m.ref_idx[l][0], m.ref_idx[l][1], m.ref_idx[l][2], m.ref_idx[l][3]);
    out += b;
    out += l ? " mvd1 " : " mvd0 ";
    for (int k = 0; k < 16; ++k) {
      snprintf(b, sizeof b, "%d:%d%s", m.mvd[l][k][0], m.mvd[l][k][1], k < 15 ? "," : "");
      out += b;
    }
    out += l ? " mv1 " : " mv0 ";
    for (int k = 0; k < 16; ++k) {
      snprintf(b, sizeof b, "%d:%d%s", m.mv[l][k][0], m.mv[l][k][1], k < 15 ? "," : "");
      out += b;
    }
    out += l ? " pic1 " : " pic0 ";
    for (int k = 0; k < 16; ++k) {
      snprintf(b, sizeof b, "%d%s", m.ref_pic[l][k], k < 15 ? "," : "");
      out += b;
    }
  }
  return out;
}

}  // namespace hv
