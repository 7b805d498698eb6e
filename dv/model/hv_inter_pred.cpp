#include "hv_inter_pred.h"

namespace hv {

static inline int clip1(int v) { return v < 0 ? 0 : v > 255 ? 255 : v; }

static inline int tap6(int a, int b, int c, int d, int e, int f) { return a - 5 * b + 20 * c + 20 * d - 5 * e + f; }

void pred_luma_rect(const uint8_t* rect, int stride, int w, int h, int frac_x, int frac_y, uint8_t* out) {
  const int ox = frac_x ? 2 : 0, oy = frac_y ? 2 : 0;
  auto G = [&](int x, int y) { return (int)rect[(y + oy) * stride + x + ox]; };

  if (!frac_x && !frac_y) {
    for (int y = 0; y < h; ++y)
      for (int x = 0; x < w; ++x) out[y * w + x] = (uint8_t)G(x, y);
    return;
  }

  // intermediate half samples, b1 on rows -2..h+2 and h1 on columns -2..w+2
  const int cols = w + 5;
  int b1[21 * 21], h1[21 * 21];
  if (frac_x) {
    int y0 = frac_y ? -2 : 0, y1 = frac_y ? h + 3 : h;
    for (int y = y0; y < y1; ++y)
      for (int x = 0; x < w; ++x)
        b1[(y + 2) * cols + x] = tap6(G(x - 2, y), G(x - 1, y), G(x, y), G(x + 1, y), G(x + 2, y), G(x + 3, y));
  }
  if (frac_y) {
    int x0 = frac_x ? -2 : 0, x1 = frac_x ? w + 3 : w;
    for (int y = 0; y < h; ++y)
      for (int x = x0; x < x1; ++x)
        h1[y * cols + x + 2] = tap6(G(x, y - 2), G(x, y - 1), G(x, y), G(x, y + 1), G(x, y + 2), G(x, y + 3));
  }

  auto b = [&](int x, int y) { return clip1((b1[(y + 2) * cols + x] + 16) >> 5); };
  auto hh = [&](int x, int y) { return clip1((h1[y * cols + x + 2] + 16) >> 5); };
  auto j = [&](int x, int y) {
    const int* r = &b1[(y + 2) * cols + x];
    int v = tap6(r[-2 * cols], r[-cols], r[0], r[cols], r[2 * cols], r[3 * cols]);
    return clip1((v + 512) >> 10);
  };

  for (int y = 0; y < h; ++y) {
    for (int x = 0; x < w; ++x) {
      int v;
      switch (frac_x * 4 + frac_y) {
        case 1: v = (G(x, y) + hh(x, y) + 1) >> 1; break;
        case 2: v = hh(x, y); break;
        case 3: v = (G(x, y + 1) + hh(x, y) + 1) >> 1; break;
        case 4: v = (G(x, y) + b(x, y) + 1) >> 1; break;
        case 5: v = (b(x, y) + hh(x, y) + 1) >> 1; break;
        case 6: v = (hh(x, y) + j(x, y) + 1) >> 1; break;
        case 7: v = (hh(x, y) + b(x, y + 1) + 1) >> 1; break;
        case 8: v = b(x, y); break;
        case 9: v = (b(x, y) + j(x, y) + 1) >> 1; break;
        case 10: v = j(x, y); break;
        case 11: v = (j(x, y) + b(x, y + 1) + 1) >> 1; break;
        case 12: v = (G(x + 1, y) + b(x, y) + 1) >> 1; break;
        case 13: v = (b(x, y) + hh(x + 1, y) + 1) >> 1; break;
        case 14: v = (j(x, y) + hh(x + 1, y) + 1) >> 1; break;
        case 15: v = (hh(x + 1, y) + b(x, y + 1) + 1) >> 1; break;
        default: v = 0; break;
      }
      out[y * w + x] = (uint8_t)v;
    }
  }
}

void pred_chroma_rect(const uint8_t* rect_interleaved, int stride, int w, int h, int frac_x, int frac_y,
                      uint8_t* out_cb, uint8_t* out_cr) {
  const int wa = (8 - frac_x) * (8 - frac_y), wb = frac_x * (8 - frac_y);
  const int wc = (8 - frac_x) * frac_y, wd = frac_x * frac_y;
  const int dx = frac_x ? 2 : 0, dy = frac_y ? stride : 0;
  for (int c = 0; c < 2; ++c) {
    uint8_t* out = c ? out_cr : out_cb;
    for (int y = 0; y < h; ++y) {
      for (int x = 0; x < w; ++x) {
        const uint8_t* p = rect_interleaved + y * stride + 2 * x + c;
        out[y * w + x] = (uint8_t)((wa * p[0] + wb * p[dx] + wc * p[dy] + wd * p[dy + dx] + 32) >> 6);
      }
    }
  }
}

void weight_samples(const uint8_t* p0, const uint8_t* p1, int n, bool use_l0, bool use_l1, const PredWeights& wt,
                    uint8_t* out) {
  if (use_l0 && use_l1) {
    for (int i = 0; i < n; ++i) {
      if (!wt.weighted) {
        out[i] = (uint8_t)((p0[i] + p1[i] + 1) >> 1);
      } else {
        int v = (p0[i] * wt.w0 + p1[i] * wt.w1 + (1 << wt.log_wd)) >> (wt.log_wd + 1);
        out[i] = (uint8_t)clip1(v + ((wt.o0 + wt.o1 + 1) >> 1));
      }
    }
    return;
  }

  const uint8_t* p = use_l1 ? p1 : p0;
  const int weight = use_l1 ? wt.w1 : wt.w0, offset = use_l1 ? wt.o1 : wt.o0;
  for (int i = 0; i < n; ++i) {
    if (!wt.weighted)
      out[i] = p[i];
    else if (wt.log_wd >= 1)
      out[i] = (uint8_t)clip1(((p[i] * weight + (1 << (wt.log_wd - 1))) >> wt.log_wd) + offset);
    else
      out[i] = (uint8_t)clip1(p[i] * weight + offset);
  }
}

}  // namespace hv
