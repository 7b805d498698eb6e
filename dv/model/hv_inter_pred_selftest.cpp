#include <cstdio>
#include <cstdlib>
#include <random>
#include <vector>

#include "hv_inter_pred.h"

using namespace hv;

static int clip3(int lo, int hi, int v) { return v < lo ? lo : v > hi ? hi : v; }
static int clip1(int v) { return clip3(0, 255, v); }

struct Plane {
  int width, height;
  std::vector<uint8_t> s;
  int at(int x, int y) const { return s[clip3(0, height - 1, y) * width + clip3(0, width - 1, x)]; }
};

// fractional sample at integer position (xi, yi) evaluated as the equations are written
static int luma_direct(const Plane& p, int xi, int yi, int xf, int yf) {
  auto G = [&](int dx, int dy) { return p.at(xi + dx, yi + dy); };
  auto b1_at = [&](int dx, int dy) {
    return G(dx - 2, dy) - 5 * G(dx - 1, dy) + 20 * G(dx, dy) + 20 * G(dx + 1, dy) - 5 * G(dx + 2, dy) + G(dx + 3, dy);
  };
  auto h1_at = [&](int dx, int dy) {
    return G(dx, dy - 2) - 5 * G(dx, dy - 1) + 20 * G(dx, dy) + 20 * G(dx, dy + 1) - 5 * G(dx, dy + 2) + G(dx, dy + 3);
  };
  int b = clip1((b1_at(0, 0) + 16) >> 5);
  int h = clip1((h1_at(0, 0) + 16) >> 5);
  int s = clip1((b1_at(0, 1) + 16) >> 5);
  int m = clip1((h1_at(1, 0) + 16) >> 5);
  int j1 = h1_at(-2, 0) - 5 * h1_at(-1, 0) + 20 * h1_at(0, 0) + 20 * h1_at(1, 0) - 5 * h1_at(2, 0) + h1_at(3, 0);
  int j = clip1((j1 + 512) >> 10);
  int Gs = G(0, 0), H = G(1, 0), M = G(0, 1);
  const int table[4][4] = {
      {Gs, (Gs + h + 1) >> 1, h, (M + h + 1) >> 1},
      {(Gs + b + 1) >> 1, (b + h + 1) >> 1, (h + j + 1) >> 1, (h + s + 1) >> 1},
      {b, (b + j + 1) >> 1, j, (j + s + 1) >> 1},
      {(H + b + 1) >> 1, (b + m + 1) >> 1, (j + m + 1) >> 1, (m + s + 1) >> 1},
  };
  return table[xf][yf];
}

int main(int argc, char** argv) {
  unsigned seed = argc > 1 ? (unsigned)strtoul(argv[1], nullptr, 0) : 1;
  std::mt19937 rng(seed);
  auto rnd = [&](int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); };
  const int sizes[7][2] = {{16, 16}, {16, 8}, {8, 16}, {8, 8}, {8, 4}, {4, 8}, {4, 4}};
  int failed = 0, checked = 0;

  Plane luma{48, 32, {}}, cb{24, 16, {}}, cr{24, 16, {}};
  for (int trial = 0; trial < 20000; ++trial) {
    // pictures with extremes mixed in to reach the clipping paths
    if (trial % 500 == 0) {
      for (Plane* p : {&luma, &cb, &cr}) {
        p->s.resize(p->width * p->height);
        for (auto& v : p->s) v = (uint8_t)(rnd(0, 3) == 0 ? (rnd(0, 1) ? 255 : 0) : rnd(0, 255));
      }
    }

    // luma
    const int* size = sizes[rnd(0, 6)];
    int w = size[0], h = size[1];
    int xf = rnd(0, 3), yf = rnd(0, 3);
    int xi = rnd(-40, luma.width + 20), yi = rnd(-40, luma.height + 20);
    int x0 = xi - (xf ? 2 : 0), y0 = yi - (yf ? 2 : 0);
    int rw = w + (xf ? 5 : 0), rh = h + (yf ? 5 : 0);
    std::vector<uint8_t> rect(rw * rh), out(w * h);
    for (int y = 0; y < rh; ++y)
      for (int x = 0; x < rw; ++x) rect[y * rw + x] = (uint8_t)luma.at(x0 + x, y0 + y);
    pred_luma_rect(rect.data(), rw, w, h, xf, yf, out.data());
    for (int y = 0; y < h; ++y) {
      for (int x = 0; x < w; ++x) {
        int want = luma_direct(luma, xi + x, yi + y, xf, yf);
        ++checked;
        if (out[y * w + x] != want && ++failed < 20)
          fprintf(stderr, "luma %dx%d phase %d,%d at %d,%d sample %d,%d: %d expected %d\n", w, h, xf, yf, xi, yi, x,
                  y, out[y * w + x], want);
      }
    }

    // chroma, 4:2:0
    int cw = w / 2, ch = h / 2;
    int cxf = rnd(0, 7), cyf = rnd(0, 7);
    int cxi = rnd(-20, cb.width + 10), cyi = rnd(-20, cb.height + 10);
    int pairs = cw + (cxf ? 1 : 0), crows = ch + (cyf ? 1 : 0);
    std::vector<uint8_t> crect(2 * pairs * crows), ocb(cw * ch), ocr(cw * ch);
    for (int y = 0; y < crows; ++y) {
      for (int x = 0; x < pairs; ++x) {
        crect[y * 2 * pairs + 2 * x] = (uint8_t)cb.at(cxi + x, cyi + y);
        crect[y * 2 * pairs + 2 * x + 1] = (uint8_t)cr.at(cxi + x, cyi + y);
      }
    }
    pred_chroma_rect(crect.data(), 2 * pairs, cw, ch, cxf, cyf, ocb.data(), ocr.data());
    for (int c = 0; c < 2; ++c) {
      const Plane& p = c ? cr : cb;
      const std::vector<uint8_t>& o = c ? ocr : ocb;
      for (int y = 0; y < ch; ++y) {
        for (int x = 0; x < cw; ++x) {
          int xa = cxi + x, ya = cyi + y;
          int want = ((8 - cxf) * (8 - cyf) * p.at(xa, ya) + cxf * (8 - cyf) * p.at(xa + 1, ya) +
                      (8 - cxf) * cyf * p.at(xa, ya + 1) + cxf * cyf * p.at(xa + 1, ya + 1) + 32) >>
                     6;
          ++checked;
          if (o[y * cw + x] != want && ++failed < 20)
            fprintf(stderr, "chroma %d %dx%d phase %d,%d sample %d,%d: %d expected %d\n", c, cw, ch, cxf, cyf, x, y,
                    o[y * cw + x], want);
        }
      }
    }

    // weighted sample prediction
    PredWeights wt;
    wt.weighted = rnd(0, 3) != 0;
    wt.log_wd = rnd(0, 7);
    wt.w0 = rnd(-128, 127);
    wt.w1 = rnd(-128, 127);
    wt.o0 = rnd(-128, 127);
    wt.o1 = rnd(-128, 127);
    int lists = rnd(1, 3);
    bool l0 = lists & 1, l1 = lists & 2;
    uint8_t p0[64], p1[64], pw[64];
    for (int i = 0; i < 64; ++i) {
      p0[i] = (uint8_t)rnd(0, 255);
      p1[i] = (uint8_t)rnd(0, 255);
    }
    weight_samples(p0, p1, 64, l0, l1, wt, pw);
    for (int i = 0; i < 64; ++i) {
      int want;
      if (!wt.weighted) {
        want = l0 && l1 ? (p0[i] + p1[i] + 1) >> 1 : l0 ? p0[i] : p1[i];
      } else if (l0 && l1) {
        want = clip1(((p0[i] * wt.w0 + p1[i] * wt.w1 + (1 << wt.log_wd)) >> (wt.log_wd + 1)) +
                     ((wt.o0 + wt.o1 + 1) >> 1));
      } else {
        int pv = l0 ? p0[i] : p1[i], wv = l0 ? wt.w0 : wt.w1, ov = l0 ? wt.o0 : wt.o1;
        want = wt.log_wd >= 1 ? clip1(((pv * wv + (1 << (wt.log_wd - 1))) >> wt.log_wd) + ov) : clip1(pv * wv + ov);
      }
      ++checked;
      if (pw[i] != want && ++failed < 20)
        fprintf(stderr, "weights lists %d log_wd %d sample %d: %d expected %d\n", lists, wt.log_wd, i, pw[i], want);
    }
  }

  printf("%s: %d samples checked, %d wrong\n", failed ? "FAIL" : "PASS", checked, failed);
  return failed ? 1 : 0;
}
