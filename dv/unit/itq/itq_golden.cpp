#include "itq_golden.h"

#include <algorithm>

#include "hv_tables.h"

namespace itq {
namespace {

constexpr int64_t kMin16 = -32768;
constexpr int64_t kMax16 = 32767;

struct Range {
  bool ok = true;
  int64_t operator()(int64_t v) {
    if (v < kMin16 || v > kMax16) ok = false;
    return v;
  }
};

bool is_inter(int kind) { return kind == kP || kind == kB || kind == kPSkip || kind == kBSkip; }

// luma4x4BlkIdx to the raster index of the block in the 4x4 grid of the macroblock (6.4.3)
int luma_block_raster(int blk) {
  int x = ((blk >> 2) & 1) * 2 + (blk & 1);
  int y = ((blk >> 3) & 1) * 2 + ((blk >> 1) & 1);
  return 4 * y + x;
}

int64_t level_scale4(const ScalingLists& lists, int list, int m, int i, int j) {
  return int64_t(lists.list4[list][4 * i + j]) * hv::norm_adjust4x4(m, i, j);
}

int64_t level_scale8(const ScalingLists& lists, int list, int m, int i, int j) {
  return int64_t(lists.list8[list][8 * i + j]) * hv::norm_adjust8x8(m, i, j);
}

// 8.5.12.1, with c[0] replaced by the DC path result when dc is given
void scale4x4(const int16_t* c, int qp, const ScalingLists& lists, int list, const int64_t* dc,
              int64_t* d, Range& range) {
  for (int i = 0; i < 4; i++) {
    for (int j = 0; j < 4; j++) {
      int k = 4 * i + j;
      if (k == 0 && dc) {
        d[k] = *dc;
      } else {
        int64_t ls = level_scale4(lists, list, qp % 6, i, j);
        if (qp >= 24) {
          d[k] = (c[k] * ls) << (qp / 6 - 4);
        } else {
          d[k] = (c[k] * ls + (int64_t(1) << (3 - qp / 6))) >> (4 - qp / 6);
        }
      }
      range(d[k]);
    }
  }
}

// 8.5.12.2
void idct4x4(const int64_t* d, int* r, Range& range) {
  int64_t f[16];
  int64_t h[16];
  for (int i = 0; i < 4; i++) {
    int64_t e0 = range(d[4 * i + 0] + d[4 * i + 2]);
    int64_t e1 = range(d[4 * i + 0] - d[4 * i + 2]);
    int64_t e2 = range((d[4 * i + 1] >> 1) - d[4 * i + 3]);
    int64_t e3 = range(d[4 * i + 1] + (d[4 * i + 3] >> 1));
    f[4 * i + 0] = range(e0 + e3);
    f[4 * i + 1] = range(e1 + e2);
    f[4 * i + 2] = range(e1 - e2);
    f[4 * i + 3] = range(e0 - e3);
  }
  for (int j = 0; j < 4; j++) {
    int64_t g0 = range(f[0 * 4 + j] + f[2 * 4 + j]);
    int64_t g1 = range(f[0 * 4 + j] - f[2 * 4 + j]);
    int64_t g2 = range((f[1 * 4 + j] >> 1) - f[3 * 4 + j]);
    int64_t g3 = range(f[1 * 4 + j] + (f[3 * 4 + j] >> 1));
    h[0 * 4 + j] = range(g0 + g3);
    h[1 * 4 + j] = range(g1 + g2);
    h[2 * 4 + j] = range(g1 - g2);
    h[3 * 4 + j] = range(g0 - g3);
  }
  for (int k = 0; k < 16; k++) r[k] = int((h[k] + 32) >> 6);
}

// 8.5.13.1
void scale8x8(const int16_t* c, int qp, const ScalingLists& lists, int list, int64_t* d, Range& range) {
  for (int i = 0; i < 8; i++) {
    for (int j = 0; j < 8; j++) {
      int k = 8 * i + j;
      int64_t ls = level_scale8(lists, list, qp % 6, i, j);
      if (qp >= 36) {
        d[k] = (c[k] * ls) << (qp / 6 - 6);
      } else {
        d[k] = (c[k] * ls + (int64_t(1) << (5 - qp / 6))) >> (6 - qp / 6);
      }
      range(d[k]);
    }
  }
}

// one dimension of 8.5.13.2, equations 8-338 to 8-361
void idct8_1d(const int64_t* x, int64_t* y, Range& range) {
  int64_t e0 = range(x[0] + x[4]);
  int64_t e1 = range(-x[3] + x[5] - x[7] - (x[7] >> 1));
  int64_t e2 = range(x[0] - x[4]);
  int64_t e3 = range(x[1] + x[7] - x[3] - (x[3] >> 1));
  int64_t e4 = range((x[2] >> 1) - x[6]);
  int64_t e5 = range(-x[1] + x[7] + x[5] + (x[5] >> 1));
  int64_t e6 = range(x[2] + (x[6] >> 1));
  int64_t e7 = range(x[3] + x[5] + x[1] + (x[1] >> 1));
  int64_t f0 = range(e0 + e6);
  int64_t f1 = range(e1 + (e7 >> 2));
  int64_t f2 = range(e2 + e4);
  int64_t f3 = range(e3 + (e5 >> 2));
  int64_t f4 = range(e2 - e4);
  int64_t f5 = range((e3 >> 2) - e5);
  int64_t f6 = range(e0 - e6);
  int64_t f7 = range(e7 - (e1 >> 2));
  y[0] = range(f0 + f7);
  y[1] = range(f2 + f5);
  y[2] = range(f4 + f3);
  y[3] = range(f6 + f1);
  y[4] = range(f6 - f1);
  y[5] = range(f4 - f3);
  y[6] = range(f2 - f5);
  y[7] = range(f0 - f7);
}

void idct8x8(const int64_t* d, int* r, Range& range) {
  int64_t g[64];
  int64_t m[64];
  for (int i = 0; i < 8; i++) idct8_1d(&d[8 * i], &g[8 * i], range);
  for (int j = 0; j < 8; j++) {
    int64_t col[8];
    int64_t out[8];
    for (int i = 0; i < 8; i++) col[i] = g[8 * i + j];
    idct8_1d(col, out, range);
    for (int i = 0; i < 8; i++) m[8 * i + j] = out[i];
  }
  for (int k = 0; k < 64; k++) r[k] = int((m[k] + 32) >> 6);
}

// 8.5.10
void luma_dc(const int16_t* c, int qp, const ScalingLists& lists, int64_t* dcy, Range& range) {
  static const int kH[4][4] = {{1, 1, 1, 1}, {1, 1, -1, -1}, {1, -1, -1, 1}, {1, -1, 1, -1}};
  int64_t t[16];
  int64_t f[16];
  for (int i = 0; i < 4; i++) {
    for (int j = 0; j < 4; j++) {
      int64_t s = 0;
      for (int k = 0; k < 4; k++) s += kH[i][k] * int64_t(c[4 * k + j]);
      t[4 * i + j] = s;
    }
  }
  for (int i = 0; i < 4; i++) {
    for (int j = 0; j < 4; j++) {
      int64_t s = 0;
      for (int k = 0; k < 4; k++) s += t[4 * i + k] * kH[k][j];
      f[4 * i + j] = range(s);
    }
  }
  int64_t ls = level_scale4(lists, 0, qp % 6, 0, 0);
  for (int k = 0; k < 16; k++) {
    if (qp >= 36) {
      dcy[k] = (f[k] * ls) << (qp / 6 - 6);
    } else {
      dcy[k] = (f[k] * ls + (int64_t(1) << (5 - qp / 6))) >> (6 - qp / 6);
    }
    range(dcy[k]);
  }
}

// 8.5.11.1 and 8.5.11.2 for 4:2:0
void chroma_dc(const int16_t* c, int qpc, const ScalingLists& lists, int list, int64_t* dcc,
               Range& range) {
  int64_t f[4];
  f[0] = range(int64_t(c[0]) + c[1] + c[2] + c[3]);
  f[1] = range(int64_t(c[0]) - c[1] + c[2] - c[3]);
  f[2] = range(int64_t(c[0]) + c[1] - c[2] - c[3]);
  f[3] = range(int64_t(c[0]) - c[1] - c[2] + c[3]);
  int64_t ls = level_scale4(lists, list, qpc % 6, 0, 0);
  for (int k = 0; k < 4; k++) {
    dcc[k] = ((f[k] * ls) << (qpc / 6)) >> 5;
    range(dcc[k]);
  }
}

int saturate9(int v) { return std::min(255, std::max(-256, v)); }

}  // namespace

int chroma_qp(int qp_y, int offset) {
  int qpi = std::min(51, std::max(0, qp_y + offset));
  return hv::kChromaQp[qpi];
}

bool reconstruct(const MbInput& in, const ScalingLists& lists, int cb_qp_offset, int cr_qp_offset,
                 MbResidual& out) {
  out = MbResidual();
  Range range;
  static const int16_t kZero[16] = {};
  auto levels = [&](int blk) -> const int16_t* { return (in.sent >> blk) & 1 ? in.level[blk] : kZero; };

  if (in.kind == kConceal || in.kind == kPSkip || in.kind == kBSkip) return true;

  if (in.kind == kIPcm) {
    for (int blk = 0; blk < kNumResBlocks; blk++) {
      int coef = blk < 16 ? blk : blk + 3;
      if (!((in.sent >> coef) & 1)) continue;
      out.sent |= 1u << blk;
      for (int k = 0; k < 16; k++) out.res[blk][k] = saturate9(in.level[coef][k]);
    }
    return true;
  }

  int inter = is_inter(in.kind) ? 1 : 0;
  bool t8 = in.kind == kI8x8 || (in.transform_8x8 && (in.kind == kP || in.kind == kB));

  // luma
  if (in.kind == kI16x16) {
    int64_t dcy[16] = {};
    bool dc_sent = (in.sent >> kLumaDc) & 1;
    if (dc_sent) luma_dc(levels(kLumaDc), in.qp, lists, dcy, range);
    for (int blk = 0; blk < 16; blk++) {
      int64_t dc = dcy[luma_block_raster(blk)];
      if (!((in.sent >> blk) & 1) && dc == 0) continue;
      int64_t d[16];
      scale4x4(levels(blk), in.qp, lists, 0, &dc, d, range);
      int r[16];
      idct4x4(d, r, range);
      out.sent |= 1u << blk;
      for (int k = 0; k < 16; k++) out.res[blk][k] = saturate9(r[k]);
    }
  } else if (t8) {
    for (int b8 = 0; b8 < 4; b8++) {
      if (((in.sent >> (4 * b8)) & 0xf) == 0) continue;
      int16_t c[64];
      for (int q = 0; q < 4; q++) {
        const int16_t* src = levels(4 * b8 + q);
        for (int i = 0; i < 4; i++) {
          for (int j = 0; j < 4; j++) c[8 * (4 * (q >> 1) + i) + 4 * (q & 1) + j] = src[4 * i + j];
        }
      }
      int64_t d[64];
      scale8x8(c, in.qp, lists, inter, d, range);
      int r[64];
      idct8x8(d, r, range);
      for (int q = 0; q < 4; q++) {
        int blk = 4 * b8 + q;
        out.sent |= 1u << blk;
        for (int i = 0; i < 4; i++) {
          for (int j = 0; j < 4; j++) {
            out.res[blk][4 * i + j] = saturate9(r[8 * (4 * (q >> 1) + i) + 4 * (q & 1) + j]);
          }
        }
      }
    }
  } else {
    for (int blk = 0; blk < 16; blk++) {
      if (!((in.sent >> blk) & 1)) continue;
      int64_t d[16];
      scale4x4(levels(blk), in.qp, lists, 3 * inter, nullptr, d, range);
      int r[16];
      idct4x4(d, r, range);
      out.sent |= 1u << blk;
      for (int k = 0; k < 16; k++) out.res[blk][k] = saturate9(r[k]);
    }
  }

  // chroma, 4:2:0
  for (int comp = 0; comp < 2; comp++) {
    int qpc = chroma_qp(in.qp, comp == 0 ? cb_qp_offset : cr_qp_offset);
    int list = 3 * inter + 1 + comp;
    int64_t dcc[4] = {};
    int dc_blk = comp == 0 ? kCbDc : kCrDc;
    if ((in.sent >> dc_blk) & 1) chroma_dc(levels(dc_blk), qpc, lists, list, dcc, range);
    for (int k = 0; k < 4; k++) {
      int coef = kCbAc + 4 * comp + k;
      int blk = 16 + 4 * comp + k;
      if (!((in.sent >> coef) & 1) && dcc[k] == 0) continue;
      int64_t d[16];
      scale4x4(levels(coef), qpc, lists, list, &dcc[k], d, range);
      int r[16];
      idct4x4(d, r, range);
      out.sent |= 1u << blk;
      for (int n = 0; n < 16; n++) out.res[blk][n] = saturate9(r[n]);
    }
  }
  return range.ok;
}

}  // namespace itq
