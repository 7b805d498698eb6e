#include <algorithm>
#include <cstdlib>
#include <cstring>

#include "hv_model.h"
#include "hv_tables.h"

namespace hv {

namespace {

inline int clip3(int lo, int hi, int v) { return v < lo ? lo : v > hi ? hi : v; }
inline int blk_index(int x, int y) { return 8 * (y / 8) + 4 * (x / 8) + 2 * ((y % 8) / 4) + ((x % 8) / 4); }

}  // namespace

// clause 6.4.12.2, table 6-4
int H264Model::mbaff_locate(const MbRecord& cur, int xN, int yN, int maxW, int maxH, int& xW, int& yW) const {
  const int pair = cur.addr / 2;
  const int px = pair % W_, py = pair / W_;
  const bool top = cur.addr % 2 == 0;
  const bool frame = !cur.field;
  int pair_a = px > 0 ? 2 * (pair - 1) : -1;
  int pair_b = py > 0 ? 2 * (pair - W_) : -1;
  int pair_c = py > 0 && px < W_ - 1 ? 2 * (pair - W_ + 1) : -1;
  int pair_d = px > 0 && py > 0 ? 2 * (pair - W_ - 1) : -1;
  auto field_pair = [&](int t) { return mbs_[t].field; };
  int addr = -1, yM = 0;
  xW = (xN + maxW) % maxW;
  yW = 0;
  if (yN > maxH - 1) return -1;
  if (xN > maxW - 1 && yN >= 0) return -1;

  if (xN < 0 && yN < 0) {
    // D region
    if (frame && top) {
      addr = pair_d < 0 ? -1 : pair_d + 1;
      yM = yN;
    } else if (frame) {
      addr = pair_a;
      yM = yN;
      if (addr >= 0 && field_pair(addr)) {
        addr += 1;
        yM = (yN + maxH) >> 1;
      }
    } else if (top) {
      addr = pair_d;
      yM = yN;
      if (addr >= 0 && !field_pair(addr)) {
        addr += 1;
        yM = 2 * yN;
      }
    } else {
      addr = pair_d < 0 ? -1 : pair_d + 1;
      yM = yN;
    }
  } else if (xN < 0) {
    // A region
    addr = pair_a;
    if (addr < 0) return -1;
    bool a_field = field_pair(addr);
    if (frame && top) {
      yM = a_field ? yN >> 1 : yN;
      if (a_field && (yN & 1)) addr += 1;
    } else if (frame) {
      if (!a_field) {
        addr += 1;
        yM = yN;
      } else {
        yM = (yN + maxH) >> 1;
        if (yN & 1) addr += 1;
      }
    } else if (top) {
      if (!a_field) {
        if (yN < maxH / 2) {
          yM = yN << 1;
        } else {
          addr += 1;
          yM = (yN << 1) - maxH;
        }
      } else {
        yM = yN;
      }
    } else {
      if (!a_field) {
        if (yN < maxH / 2) {
          yM = (yN << 1) + 1;
        } else {
          addr += 1;
          yM = (yN << 1) + 1 - maxH;
        }
      } else {
        addr += 1;
        yM = yN;
      }
    }
  } else if (xN < maxW && yN >= 0) {
    addr = cur.addr;
    yM = yN;
  } else if (xN < maxW) {
    // B region
    if (frame && top) {
      addr = pair_b < 0 ? -1 : pair_b + 1;
      yM = yN;
    } else if (frame) {
      addr = cur.addr - 1;
      yM = yN;
    } else if (top) {
      addr = pair_b;
      yM = yN;
      if (addr >= 0 && !field_pair(addr)) {
        addr += 1;
        yM = 2 * yN;
      }
    } else {
      addr = pair_b < 0 ? -1 : pair_b + 1;
      yM = yN;
    }
  } else {
    // C region
    if (frame && top) {
      addr = pair_c < 0 ? -1 : pair_c + 1;
      yM = yN;
    } else if (frame) {
      addr = -1;
    } else if (top) {
      addr = pair_c;
      yM = yN;
      if (addr >= 0 && !field_pair(addr)) {
        addr += 1;
        yM = 2 * yN;
      }
    } else {
      addr = pair_c < 0 ? -1 : pair_c + 1;
      yM = yN;
    }
  }
  yW = (yM + maxH) % maxH;
  return addr;
}

bool H264Model::mbaff_pair_available(int top, const MbRecord& cur, bool for_conceal) const {
  const MbRecord& n = mbs_[top];
  if (!n.decoded) return false;
  if (!for_conceal && (n.concealed || n.slice_num != cur.slice_num)) return false;
  if (for_conceal && !options.conceal_any_slice && n.slice_num != cur.slice_num) return false;
  return true;
}

// mb_field_decoding_flag of a pair that codes none, clause 7.4.4
bool H264Model::mbaff_inferred_field(const MbRecord& cur) const {
  const int pair = cur.addr / 2;
  const int px = pair % W_, py = pair / W_;
  if (px > 0) {
    const MbRecord& a = mbs_[2 * (pair - 1)];
    if (a.decoded && a.slice_num == cur.slice_num) return a.field;
  }
  if (py > 0) {
    const MbRecord& b = mbs_[2 * (pair - W_)];
    if (b.decoded && b.slice_num == cur.slice_num) return b.field;
  }
  return false;
}

int H264Model::luma_at(const MbRecord& mb, int xN, int yN) {
  if (!mbaff_) return Y(mb.mb_x * 16 + xN, mb.mb_y * 16 + yN);
  int xW, yW;
  int a = mbaff_locate(mb, xN, yN, 16, 16, xW, yW);
  const MbRecord& n = a == mb.addr ? mb : mbs_[a];
  return Ymb(n, xW, yW);
}

int H264Model::chroma_at(const MbRecord& mb, int c, int xN, int yN) {
  if (!mbaff_) return C(c, mb.mb_x * 8 + xN, mb.mb_y * 8 + yN);
  int xW, yW;
  int a = mbaff_locate(mb, xN, yN, 8, 8, xW, yW);
  const MbRecord& n = a == mb.addr ? mb : mbs_[a];
  return Cmb(n, c, xW, yW);
}

// one field of a DPB frame, built once per picture
const Frame& H264Model::reference_field(int dpb, int bottom) {
  int k = 2 * dpb + bottom;
  Frame& v = field_view_[k];
  if (field_view_valid_[k]) return v;
  field_view_valid_[k] = true;
  const Frame& f = dpb_[dpb];
  v.alloc(f.width, f.height / 2, f.cwidth, f.cheight / 2);
  for (int y = 0; y < v.height; ++y) memcpy(&v.y[y * v.width], &f.y[(2 * y + bottom) * f.width], f.width);
  for (int y = 0; y < v.cheight; ++y) {
    memcpy(&v.cb[y * v.cwidth], &f.cb[(2 * y + bottom) * f.cwidth], f.cwidth);
    memcpy(&v.cr[y * v.cwidth], &f.cr[(2 * y + bottom) * f.cwidth], f.cwidth);
  }
  return v;
}

namespace {

// bS 1 or 0 between two inter 4x4 blocks, mvy_limit in quarter samples of the macroblocks' own structure
int motion_bs(const MbRecord& p, int bp, const MbRecord& q, int bq, int mvy_limit) {
  auto far = [&](const int* a, const int* b) {
    return std::abs(a[0] - b[0]) >= 4 || std::abs(a[1] - b[1]) >= mvy_limit;
  };
  int p0 = p.ref_pic[0][bp], p1 = p.ref_pic[1][bp], q0 = q.ref_pic[0][bq], q1 = q.ref_pic[1][bq];
  int np = (p0 >= 0) + (p1 >= 0), nq = (q0 >= 0) + (q1 >= 0);
  if (np != nq) return 1;
  if (np == 1) {
    int lp = p0 >= 0 ? 0 : 1, lq = q0 >= 0 ? 0 : 1;
    return p.ref_pic[lp][bp] != q.ref_pic[lq][bq] || far(p.mv[lp][bp], q.mv[lq][bq]);
  }
  if (np == 2) {
    if (!((p0 == q0 && p1 == q1) || (p0 == q1 && p1 == q0))) return 1;
    if (p0 != p1) {
      if (p0 == q0) return far(p.mv[0][bp], q.mv[0][bq]) || far(p.mv[1][bp], q.mv[1][bq]);
      return far(p.mv[0][bp], q.mv[1][bq]) || far(p.mv[1][bp], q.mv[0][bq]);
    }
    return (far(p.mv[0][bp], q.mv[0][bq]) || far(p.mv[1][bp], q.mv[1][bq])) &&
           (far(p.mv[0][bp], q.mv[1][bq]) || far(p.mv[1][bp], q.mv[0][bq]));
  }
  return 0;
}

// clause 8.7.2.1 for one pair of samples
int sample_bs(const MbRecord& p, int bp, const MbRecord& q, int bq, bool mb_edge, bool vertical) {
  if (p.intra() || q.intra()) return mb_edge && (vertical || (!p.field && !q.field)) ? 4 : 3;
  if (((p.luma_nz >> bp) & 1) || ((q.luma_nz >> bq) & 1)) return 2;
  if (p.field != q.field) return 1;
  return motion_bs(p, bp, q, bq, q.field ? 2 : 4);
}

}  // namespace

// Loop filter of MBAFF frames, clause 8.7. Every edge is filtered line by
// line, and the p macroblock of each line is the one that holds its p0
// sample, which covers frame and field pairs on either side.
void H264Model::deblock_mbaff() {
  const PictureJob& job = *job_;
  const int Wp = pic_.width, CWp = pic_.cwidth;
  auto qpy = [](const MbRecord& m) { return m.pcm() ? 0 : m.qp_y; };
  auto qpc = [&](const MbRecord& m, int c) {
    int off = c ? job.cr_qp_offset : job.cb_qp_offset;
    return (int)kChromaQp[clip3(0, 51, qpy(m) + off)];
  };

  // macroblock of a pair holding row r of the pair (rows_per_mb 16 luma, 8 chroma)
  auto holder = [&](int pair, int r, int rows_per_mb, int& local) -> const MbRecord& {
    const MbRecord& t = mbs_[2 * pair];
    if (t.field) {
      local = r / 2;
      return mbs_[2 * pair + (r & 1)];
    }
    local = r % rows_per_mb;
    return mbs_[2 * pair + r / rows_per_mb];
  };

  for (size_t addr = 0; addr < mbs_.size(); ++addr) {
    const MbRecord& q = mbs_[addr];
    if (q.deblock_idc == 1) continue;
    const int pair = (int)addr / 2;
    const int px = pair % W_, py = pair / W_;
    const bool top = addr % 2 == 0;
    const int fa = q.alpha_offset_div2 * 2, fb = q.beta_offset_div2 * 2;
    const int pair_y0 = (q.mb_y & ~1) * 16, pair_cy0 = (q.mb_y & ~1) * 8;
    const int row_step = q.field ? 2 : 1;
    bool left = px > 0 && !(q.deblock_idc == 2 && mbs_[2 * (pair - 1)].slice_num != q.slice_num);
    bool internal_top = !q.field && !top;
    bool above = internal_top || (py > 0 && !(q.deblock_idc == 2 && mbs_[2 * (pair - W_)].slice_num != q.slice_num));

    // left macroblock edge
    if (left) {
      int row_bs[16];
      for (int y = 0; y < 16; ++y) {
        int r = luma_row(q, y), yp;
        const MbRecord& p = holder(pair - 1, r - pair_y0, 16, yp);
        int bS = sample_bs(p, blk_index(12, yp), q, blk_index(0, y), true, true);
        row_bs[y] = bS;
        if (bS) filter_edge_samples(&pic_.y[r * Wp + px * 16], 1, bS, (qpy(p) + qpy(q) + 1) >> 1, fa, fb, false);
      }
      if (job.chroma == 1) {
        for (int k = 0; k < 8; ++k) {
          // a frame macroblock takes the bS of a luma row with the same p macroblock
          int bS = row_bs[q.field ? 2 * k : 4 * (k >> 1) + (k & 1)];
          if (!bS) continue;
          int r = chroma_row(q, k), yp;
          const MbRecord& p = holder(pair - 1, r - pair_cy0, 8, yp);
          for (int c = 0; c < 2; ++c) {
            std::vector<uint8_t>& pl = c ? pic_.cr : pic_.cb;
            filter_edge_samples(&pl[r * CWp + px * 8], 1, bS, (qpc(p, c) + qpc(q, c) + 1) >> 1, fa, fb, true);
          }
        }
      }
    }

    // internal vertical edges
    for (int e = 1; e < 4; ++e) {
      if (q.transform_8x8 && (e & 1)) continue;
      int row_bs[16];
      for (int y = 0; y < 16; ++y) {
        int bS = sample_bs(q, blk_index(4 * e - 4, y), q, blk_index(4 * e, y), false, true);
        row_bs[y] = bS;
        if (bS) filter_edge_samples(&pic_.y[luma_row(q, y) * Wp + px * 16 + 4 * e], 1, bS, qpy(q), fa, fb, false);
      }
      if (job.chroma == 1 && e == 2)
        for (int k = 0; k < 8; ++k) {
          int bS = row_bs[2 * k];
          if (!bS) continue;
          for (int c = 0; c < 2; ++c) {
            std::vector<uint8_t>& pl = c ? pic_.cr : pic_.cb;
            filter_edge_samples(&pl[chroma_row(q, k) * CWp + px * 8 + 4], 1, bS, qpc(q, c), fa, fb, true);
          }
        }
    }

    // top macroblock edge
    if (above) {
      bool double_edge = !q.field && top && mbs_[2 * (pair - W_)].field;
      for (int pass = 0; pass < (double_edge ? 2 : 1); ++pass) {
        // a frame macroblock under a field pair is filtered once per field
        int step = double_edge ? 2 : row_step;
        int q0_row = luma_row(q, 0) + pass;
        int p0_row = q0_row - step;
        int yp;
        const MbRecord& p = internal_top ? mbs_[addr - 1] : holder(pair - W_, p0_row - (pair_y0 - 32), 16, yp);
        if (internal_top) yp = 15;
        int col_bs[16];
        for (int x = 0; x < 16; ++x) {
          int bS = sample_bs(p, blk_index(x, yp), q, blk_index(x, 0), true, false);
          col_bs[x] = bS;
          if (bS)
            filter_edge_samples(&pic_.y[q0_row * Wp + px * 16 + x], step * Wp, bS, (qpy(p) + qpy(q) + 1) >> 1, fa, fb,
                                false);
        }
        if (job.chroma == 1) {
          int cq0_row = chroma_row(q, 0) + pass;
          for (int k = 0; k < 8; ++k) {
            int bS = col_bs[2 * k];
            if (!bS) continue;
            for (int c = 0; c < 2; ++c) {
              std::vector<uint8_t>& pl = c ? pic_.cr : pic_.cb;
              filter_edge_samples(&pl[cq0_row * CWp + px * 8 + k], step * CWp, bS, (qpc(p, c) + qpc(q, c) + 1) >> 1,
                                  fa, fb, true);
            }
          }
        }
      }
    }

    // internal horizontal edges
    for (int e = 1; e < 4; ++e) {
      if (q.transform_8x8 && (e & 1)) continue;
      int col_bs[16];
      for (int x = 0; x < 16; ++x) {
        int bS = sample_bs(q, blk_index(x, 4 * e - 4), q, blk_index(x, 4 * e), false, false);
        col_bs[x] = bS;
        if (bS)
          filter_edge_samples(&pic_.y[luma_row(q, 4 * e) * Wp + px * 16 + x], row_step * Wp, bS, qpy(q), fa, fb, false);
      }
      if (job.chroma == 1 && e == 2)
        for (int k = 0; k < 8; ++k) {
          int bS = col_bs[2 * k];
          if (!bS) continue;
          for (int c = 0; c < 2; ++c) {
            std::vector<uint8_t>& pl = c ? pic_.cr : pic_.cb;
            filter_edge_samples(&pl[chroma_row(q, 4) * CWp + px * 8 + k], row_step * CWp, bS, qpc(q, c), fa, fb, true);
          }
        }
    }
  }
}

}  // namespace hv
