#include "dbf_golden.h"

#include <cstdlib>

#include "hv_tables.h"

namespace dbf {

long bs_lines[5] = {0, 0, 0, 0, 0};
std::vector<LineTrace>* line_trace = nullptr;
long field_rule_lines[3] = {0, 0, 0};
const std::vector<int>* ref_frame = nullptr;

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

// 8.7, macroblocks in address order, luma before chroma, vertical before horizontal
void filter_picture(Picture& pic) {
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
