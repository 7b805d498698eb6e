#include "dbf_golden.h"

#include <cstdlib>

#include "hv_tables.h"

namespace dbf {

long bs_lines[5] = {0, 0, 0, 0, 0};
std::vector<LineTrace>* line_trace = nullptr;
long field_rule_lines[3] = {0, 0, 0};
const std::vector<int>* ref_frame = nullptr;
long mbaff_lines[4] = {0, 0, 0, 0};

static int clip3(int lo, int hi, int v) { return v < lo ? lo : (v > hi ? hi : v); }

bool is_intra(int kind) { return kind <= IPCM || kind == CONCEAL; }

int blk_index(int bx, int by) { return 8 * (by / 2) + 4 * (bx / 2) + 2 * (by % 2) + (bx % 2); }

// 8.7.2.3 and 8.7.2.4
bool filter_line(int* p, int* q, bool chroma, int bs, int index_a, int index_b) {
  const int alpha = hv::kAlpha[index_a];
  const int beta = hv::kBeta[index_b];
  const bool filter = bs != 0 && std::abs(p[0] - q[0]) < alpha && std::abs(p[1] - p[0]) < beta &&
                      std::abs(q[1] - q[0]) < beta;
  if (!filter) return false;
  const int ap = std::abs(p[2] - p[0]);
  const int aq = std::abs(q[2] - q[0]);
  int pf[3] = {p[0], p[1], p[2]};
  int qf[3] = {q[0], q[1], q[2]};
  if (bs < 4) {
    const int tc0 = hv::kTc0[index_a][bs - 1];
    const int tc = chroma ? tc0 + 1 : tc0 + (ap < beta ? 1 : 0) + (aq < beta ? 1 : 0);
    const int delta = clip3(-tc, tc, (((q[0] - p[0]) * 4) + (p[1] - q[1]) + 4) >> 3);
    pf[0] = clip3(0, 255, p[0] + delta);
    qf[0] = clip3(0, 255, q[0] - delta);
    if (!chroma && ap < beta) pf[1] = p[1] + clip3(-tc0, tc0, (p[2] + ((p[0] + q[0] + 1) >> 1) - (p[1] * 2)) >> 1);
    if (!chroma && aq < beta) qf[1] = q[1] + clip3(-tc0, tc0, (q[2] + ((p[0] + q[0] + 1) >> 1) - (q[1] * 2)) >> 1);
  } else {
    const bool near = std::abs(p[0] - q[0]) < ((alpha >> 2) + 2);
    if (!chroma && ap < beta && near) {
      pf[0] = (p[2] + 2 * p[1] + 2 * p[0] + 2 * q[0] + q[1] + 4) >> 3;
      pf[1] = (p[2] + p[1] + p[0] + q[0] + 2) >> 2;
      pf[2] = (2 * p[3] + 3 * p[2] + p[1] + p[0] + q[0] + 4) >> 3;
    } else {
      pf[0] = (2 * p[1] + p[0] + q[1] + 2) >> 2;
    }
    if (!chroma && aq < beta && near) {
      qf[0] = (p[1] + 2 * p[0] + 2 * q[0] + 2 * q[1] + q[2] + 4) >> 3;
      qf[1] = (p[0] + q[0] + q[1] + q[2] + 2) >> 2;
      qf[2] = (2 * q[3] + 3 * q[2] + q[1] + q[0] + p[0] + 4) >> 3;
    } else {
      qf[0] = (2 * q[1] + q[0] + p[1] + 2) >> 2;
    }
  }
  for (int i = 0; i < 3; i++) {
    p[i] = pf[i];
    q[i] = qf[i];
  }
  return true;
}

// 8.7.2.1, frame macroblocks of a frame picture or field macroblocks of a field picture.
// In a field picture bS 4 is kept for vertical macroblock edges, and a vertical vector
// difference of 2 quarter field samples counts as 4 quarter frame samples.
static int motion_bs(const BlockMotion& a, const BlockMotion& b, int limit_y, const std::vector<int>* frame_of) {
  auto ref = [frame_of](const BlockMotion& m, int l) { return frame_of ? (*frame_of)[m.ref[l]] : m.ref[l]; };
  const int na = a.valid[0] + a.valid[1];
  const int nb = b.valid[0] + b.valid[1];
  if (na != nb) return 1;
  auto far = [limit_y](const BlockMotion& x, int lx, const BlockMotion& y, int ly) {
    return std::abs(x.mv_x[lx] - y.mv_x[ly]) >= 4 || std::abs(x.mv_y[lx] - y.mv_y[ly]) >= limit_y;
  };
  if (na == 1) {
    const int la = a.valid[0] ? 0 : 1;
    const int lb = b.valid[0] ? 0 : 1;
    if (ref(a, la) != ref(b, lb)) return 1;
    return far(a, la, b, lb) ? 1 : 0;
  }
  if (na == 2) {
    const int a0 = ref(a, 0), a1 = ref(a, 1), b0 = ref(b, 0), b1 = ref(b, 1);
    const bool same_pairs = (a0 == b0 && a1 == b1) || (a0 == b1 && a1 == b0);
    if (!same_pairs) return 1;
    if (a0 != a1) {
      if (a0 == b0) return (far(a, 0, b, 0) || far(a, 1, b, 1)) ? 1 : 0;
      return (far(a, 0, b, 1) || far(a, 1, b, 0)) ? 1 : 0;
    }
    return ((far(a, 0, b, 0) || far(a, 1, b, 1)) && (far(a, 0, b, 1) || far(a, 1, b, 0))) ? 1 : 0;
  }
  return 0;
}

static int derive_bs(const MbInfo& mp, int blk_p, const MbInfo& mq, int blk_q, bool mb_edge, bool vertical,
                     bool field) {
  if (is_intra(mp.kind) || is_intra(mq.kind)) {
    if (field && mb_edge && !vertical) field_rule_lines[0]++;
    return (mb_edge && (vertical || !field)) ? 4 : 3;
  }
  if (mp.nz[blk_p] || mq.nz[blk_q]) return 2;
  const BlockMotion& a = mp.motion[blk_p];
  const BlockMotion& b = mq.motion[blk_q];
  const int bs = motion_bs(a, b, field ? 2 : 4, nullptr);
  if (field && bs != motion_bs(a, b, 4, nullptr)) field_rule_lines[1]++;
  if (field && ref_frame && bs != motion_bs(a, b, 2, ref_frame)) field_rule_lines[2]++;
  return bs;
}

static int chroma_qp(int qp, int offset) { return hv::kChromaQp[clip3(0, 51, qp + offset)]; }

// Filters one edge of one component. Luma edges are at 4*edge samples,
// chroma edges at 4*edge chroma samples (4:2:0).
static void filter_edge(Picture& pic, int mb_addr, int comp, bool vertical, int edge) {
  const int w = pic.width_mbs;
  const int mx = mb_addr % w, my = mb_addr / w;
  const MbInfo& mq = pic.mbs[mb_addr];
  const bool mb_edge = edge == 0;
  const int p_addr = mb_edge ? (vertical ? mb_addr - 1 : mb_addr - w) : mb_addr;
  const MbInfo& mp = pic.mbs[p_addr];
  const bool chroma = comp != 0;
  const int size = chroma ? 8 : 16;
  const int stride = chroma ? pic.chroma_stride() : pic.luma_stride();
  uint8_t* plane = comp == 0 ? pic.luma.data() : (comp == 1 ? pic.cb.data() : pic.cr.data());
  const int x0 = mx * size, y0 = my * size;

  int qpp = mp.kind == IPCM ? 0 : mp.qp;
  int qpq = mq.kind == IPCM ? 0 : mq.qp;
  if (chroma) {
    const int off = comp == 1 ? pic.cb_qp_offset : pic.cr_qp_offset;
    qpp = chroma_qp(qpp, off);
    qpq = chroma_qp(qpq, off);
  }
  const int qpav = (qpp + qpq + 1) >> 1;
  const int index_a = clip3(0, 51, qpav + 2 * mq.alpha_offset_div2);
  const int index_b = clip3(0, 51, qpav + 2 * mq.beta_offset_div2);

  for (int k = 0; k < size; k++) {
    // luma position of q0 inside the macroblock, for bS
    const int qx = vertical ? 4 * edge : k;
    const int qy = vertical ? k : 4 * edge;
    const int lqx = chroma ? qx * 2 : qx;
    const int lqy = chroma ? qy * 2 : qy;
    const int blk_q = blk_index(lqx / 4, lqy / 4);
    int pbx = lqx / 4, pby = lqy / 4;
    if (vertical) pbx = mb_edge ? 3 : pbx - 1;
    else pby = mb_edge ? 3 : pby - 1;
    const int blk_p = blk_index(pbx, pby);
    const int bs = derive_bs(mp, blk_p, mq, blk_q, mb_edge, vertical, pic.field);
    bs_lines[bs]++;
    int p[4], q[4];
    for (int i = 0; i < 4; i++) {
      const int px = vertical ? x0 + qx - 1 - i : x0 + qx;
      const int py = vertical ? y0 + qy : y0 + qy - 1 - i;
      const int sx = vertical ? x0 + qx + i : x0 + qx;
      const int sy = vertical ? y0 + qy : y0 + qy + i;
      const bool pin = !chroma || i < 2;  // chroma reads p1..q1 only
      p[i] = pin ? plane[py * stride + px] : 0;
      q[i] = pin ? plane[sy * stride + sx] : 0;
    }
    if (line_trace) {
      int tp[4] = {p[0], p[1], p[2], p[3]}, tq[4] = {q[0], q[1], q[2], q[3]};
      const bool sensitive = filter_line(tp, tq, chroma, 1, index_a, index_b) && (tp[0] != p[0] || tq[0] != q[0]);
      line_trace->push_back({mb_addr, comp, edge, k, bs, vertical, sensitive});
    }
    if (filter_line(p, q, chroma, bs, index_a, index_b)) {
      for (int i = 0; i < 3; i++) {
        if (chroma && i > 0) break;
        const int px = vertical ? x0 + qx - 1 - i : x0 + qx;
        const int py = vertical ? y0 + qy : y0 + qy - 1 - i;
        const int sx = vertical ? x0 + qx + i : x0 + qx;
        const int sy = vertical ? y0 + qy : y0 + qy + i;
        plane[py * stride + px] = static_cast<uint8_t>(p[i]);
        plane[sy * stride + sx] = static_cast<uint8_t>(q[i]);
      }
    }
  }
}

// 8.7.2.1 in an MBAFF frame. mixedModeEdgeFlag is set when one side is a field macroblock
// and the other a frame macroblock, and vertical vectors of field macroblocks are in field units.
int mbaff_bs(const MbInfo& p, int blk_p, const MbInfo& q, int blk_q, bool mb_edge, bool vertical) {
  if (is_intra(p.kind) || is_intra(q.kind)) return (mb_edge && (vertical || (!p.field && !q.field))) ? 4 : 3;
  if (p.nz[blk_p] || q.nz[blk_q]) return 2;
  if (p.field != q.field) return 1;
  return motion_bs(p.motion[blk_p], q.motion[blk_q], q.field ? 2 : 4, nullptr);
}

namespace {

struct MbaffFrame {
  Picture& pic;
  int w;

  // picture row of row y of macroblock m, luma (rows 16) or chroma (rows 8)
  int row(int m, int y, int rows) const {
    const int pair_row = (m / 2) / w;
    return pic.mbs[m].field ? 2 * rows * pair_row + (m & 1) + 2 * y : 2 * rows * pair_row + rows * (m & 1) + y;
  }
  // macroblock of pair holding row r of the pair, and the row inside that macroblock
  int holder(int pair, int r, int rows, int& local) const {
    if (pic.mbs[2 * pair].field) {
      local = r / 2;
      return 2 * pair + (r & 1);
    }
    local = r % rows;
    return 2 * pair + r / rows;
  }
  int qp(int m, int comp) const {
    const MbInfo& mb = pic.mbs[m];
    const int qpy = mb.kind == IPCM ? 0 : mb.qp;
    if (comp == 0) return qpy;
    return chroma_qp(qpy, comp == 1 ? pic.cb_qp_offset : pic.cr_qp_offset);
  }
  uint8_t* plane(int comp) { return comp == 0 ? pic.luma.data() : (comp == 1 ? pic.cb.data() : pic.cr.data()); }
  int stride(int comp) const { return comp == 0 ? pic.luma_stride() : pic.chroma_stride(); }

  // one line across an edge, q0 at (x, y), p0 one sample left or `step` rows up
  void line(int comp, int x, int y, bool vertical, int step, int bs, int p_mb, int q_mb) {
    bs_lines[bs]++;
    if (bs == 0) return;
    const bool chroma = comp != 0;
    const int s = stride(comp);
    uint8_t* pl = plane(comp);
    auto at = [&](bool q_side, int i) -> uint8_t& {
      if (vertical) return pl[y * s + (q_side ? x + i : x - 1 - i)];
      return pl[(q_side ? y + step * i : y - step * (i + 1)) * s + x];
    };
    const int qpav = (qp(p_mb, comp) + qp(q_mb, comp) + 1) >> 1;
    const MbInfo& q = pic.mbs[q_mb];
    const int index_a = clip3(0, 51, qpav + 2 * q.alpha_offset_div2);
    const int index_b = clip3(0, 51, qpav + 2 * q.beta_offset_div2);
    const int reach = chroma ? 2 : 4;
    int p[4] = {0, 0, 0, 0}, qs[4] = {0, 0, 0, 0};
    for (int i = 0; i < reach; i++) {
      p[i] = at(false, i);
      qs[i] = at(true, i);
    }
    if (!filter_line(p, qs, chroma, bs, index_a, index_b)) return;
    for (int i = 0; i < (chroma ? 1 : 3); i++) {
      at(false, i) = static_cast<uint8_t>(p[i]);
      at(true, i) = static_cast<uint8_t>(qs[i]);
    }
  }

  void filter_mb(int m) {
    const MbInfo& q = pic.mbs[m];
    if (q.idc == 1) return;
    const int pair = m / 2, px = pair % w, py = pair / w;
    const bool top = (m & 1) == 0;
    const bool chroma = !pic.mono;
    auto same_slice = [&](int other) { return q.idc != 2 || pic.mbs[other].slice_num == q.slice_num; };
    const bool left = px > 0 && same_slice(2 * (pair - 1));
    const bool internal_top = !q.field && !top;
    const bool above = internal_top || (py > 0 && same_slice(2 * (pair - w)));
    const int step = q.field ? 2 : 1;
    const int pair_y = 32 * py, pair_cy = 16 * py;

    // left macroblock edge, p taken per line from the macroblock that holds p0
    if (left) {
      int line_bs[16];
      const bool mixed = pic.mbs[2 * (pair - 1)].field != q.field;
      for (int y = 0; y < 16; y++) {
        const int r = row(m, y, 16);
        int local;
        const int p_mb = holder(pair - 1, r - pair_y, 16, local);
        line_bs[y] = mbaff_bs(pic.mbs[p_mb], blk_index(3, local / 4), q, blk_index(0, y / 4), true, true);
        if (mixed) mbaff_lines[0]++;
        line(0, 16 * px, r, true, 1, line_bs[y], p_mb, m);
      }
      if (chroma) {
        for (int k = 0; k < 8; k++) {
          // a frame macroblock takes the luma line of the same p macroblock, as ffmpeg does
          const int luma_line = q.field ? 2 * k : 4 * (k / 2) + k % 2;
          const int r = row(m, k, 8);
          int local;
          const int p_mb = holder(pair - 1, r - pair_cy, 8, local);
          for (int comp = 1; comp < 3; comp++) line(comp, 8 * px, r, true, 1, line_bs[luma_line], p_mb, m);
        }
      }
    }

    // internal vertical edges
    for (int e = 1; e < 4; e++) {
      if (q.transform_8x8 && (e & 1)) continue;
      int line_bs[16];
      for (int y = 0; y < 16; y++) {
        line_bs[y] = mbaff_bs(q, blk_index(e - 1, y / 4), q, blk_index(e, y / 4), false, true);
        line(0, 16 * px + 4 * e, row(m, y, 16), true, 1, line_bs[y], m, m);
      }
      if (chroma && e == 2)
        for (int k = 0; k < 8; k++)
          for (int comp = 1; comp < 3; comp++) line(comp, 8 * px + 4, row(m, k, 8), true, 1, line_bs[2 * k], m, m);
    }

    // top macroblock edge, twice with field steps for a frame macroblock under a field pair
    if (above) {
      const bool upper_field = !internal_top && pic.mbs[2 * (pair - w)].field;
      const bool two_fields = !q.field && top && upper_field;
      const int edge_step = two_fields ? 2 : step;
      for (int pass = 0; pass < (two_fields ? 2 : 1); pass++) {
        const int q0 = row(m, 0, 16) + pass;
        const int p0 = q0 - edge_step;
        int local = 15;
        const int p_mb = internal_top ? m - 1 : holder(pair - w, p0 - (pair_y - 32), 16, local);
        int column_bs[16];
        for (int x = 0; x < 16; x++) {
          column_bs[x] = mbaff_bs(pic.mbs[p_mb], blk_index(x / 4, local / 4), q, blk_index(x / 4, 0), true, false);
          if (two_fields) mbaff_lines[1]++;
          else if (!internal_top && q.field && !upper_field) mbaff_lines[2]++;
          else if (!internal_top && q.field) mbaff_lines[3]++;
          line(0, 16 * px + x, q0, false, edge_step, column_bs[x], p_mb, m);
        }
        if (chroma) {
          const int cq0 = row(m, 0, 8) + pass;
          int clocal = 7;
          const int cp_mb = internal_top ? m - 1 : holder(pair - w, cq0 - edge_step - (pair_cy - 16), 8, clocal);
          for (int k = 0; k < 8; k++)
            for (int comp = 1; comp < 3; comp++) line(comp, 8 * px + k, cq0, false, edge_step, column_bs[2 * k], cp_mb, m);
        }
      }
    }

    // internal horizontal edges
    for (int e = 1; e < 4; e++) {
      if (q.transform_8x8 && (e & 1)) continue;
      int column_bs[16];
      for (int x = 0; x < 16; x++) {
        column_bs[x] = mbaff_bs(q, blk_index(x / 4, e - 1), q, blk_index(x / 4, e), false, false);
        line(0, 16 * px + x, row(m, 4 * e, 16), false, step, column_bs[x], m, m);
      }
      if (chroma && e == 2)
        for (int k = 0; k < 8; k++)
          for (int comp = 1; comp < 3; comp++) line(comp, 8 * px + k, row(m, 4, 8), false, step, column_bs[2 * k], m, m);
    }
  }
};

}  // namespace

// 8.7, macroblocks in address order, luma before chroma, vertical before horizontal
void filter_picture(Picture& pic) {
  if (pic.mbaff) {
    MbaffFrame frame{pic, pic.width_mbs};
    for (int m = 0; m < pic.width_mbs * pic.height_mbs; m++) frame.filter_mb(m);
    return;
  }
  const int w = pic.width_mbs;
  for (int addr = 0; addr < w * pic.height_mbs; addr++) {
    const MbInfo& mb = pic.mbs[addr];
    const int mx = addr % w, my = addr / w;
    bool left = mx != 0, top = my != 0;
    if (mb.idc == 1) left = top = false;
    if (mb.idc == 2) {
      if (left && pic.mbs[addr - 1].slice_num != mb.slice_num) left = false;
      if (top && pic.mbs[addr - w].slice_num != mb.slice_num) top = false;
    }
    const bool internal = mb.idc != 1;
    const int comps = pic.mono ? 1 : 3;
    for (int comp = 0; comp < comps; comp++) {
      const int edges = comp == 0 ? 4 : 2;
      for (int dir = 0; dir < 2; dir++) {
        const bool vertical = dir == 0;
        for (int e = 0; e < edges; e++) {
          if (e == 0 && !(vertical ? left : top)) continue;
          if (e != 0 && !internal) continue;
          if (comp == 0 && mb.transform_8x8 && (e & 1)) continue;
          filter_edge(pic, addr, comp, vertical, e);
        }
      }
    }
  }
}

}  // namespace dbf
