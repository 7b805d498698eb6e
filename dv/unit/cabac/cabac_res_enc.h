#pragma once
// Residual blocks coded with the binarization and context selection of
// ITU-T H.264, clauses 9.3.2.3 and 9.3.3.1.3, on the model's encoder.
#include <algorithm>
#include <cstdlib>
#include <vector>

#include "hv_cabac.h"

namespace cabac_tb {

struct Block {
  int cat = 2;
  int field = 0;
  int cbf_inc = 0;
  int max_coeff = 16;
  std::vector<int> coef;  // by scan position
};

// ctxIdx of residual block elements, tables 9-34, 9-40 and 9-43
constexpr int kCbfOffset[5] = {0, 4, 8, 12, 16};
constexpr int kMapOffset[5] = {0, 15, 29, 44, 47};
constexpr int kLevelOffset[6] = {0, 10, 20, 30, 39, 0};
constexpr int kSig8Frame[63] = {0, 1, 2, 3, 4, 5, 5, 4, 4, 3, 3, 4, 4, 4, 5, 5, 4, 4, 4, 4, 3,
                            3, 6, 7, 7, 7, 8, 9, 10, 9, 8, 7, 7, 6, 11, 12, 13, 11, 6, 7, 8, 9,
                            14, 10, 9, 8, 6, 11, 12, 13, 11, 6, 9, 14, 10, 9, 11, 12, 13, 11, 14, 10, 12};
constexpr int kSig8Field[63] = {0, 1, 1, 2, 2, 3, 3, 4, 5, 6, 7, 7, 7, 8, 4, 5, 6, 9, 10, 10, 8,
                            11, 12, 11, 9, 9, 10, 10, 8, 11, 12, 11, 9, 9, 10, 10, 8, 11, 12, 11, 9, 9,
                            10, 10, 8, 13, 13, 9, 9, 10, 10, 8, 13, 13, 9, 9, 10, 10, 14, 14, 14, 14, 14};

inline int last8(int pos) {
  if (pos == 0) return 0;
  if (pos < 16) return 1;
  if (pos < 32) return 2;
  if (pos < 40) return 3;
  if (pos < 48) return 4;
  return 5 + (pos - 48) / 4;
}

inline int sig_ctx(const Block& b, int pos) {
  if (b.cat == 5) return (b.field ? 436 : 402) + (b.field ? kSig8Field[pos] : kSig8Frame[pos]);
  int inc = b.cat == 3 ? std::min(pos, 2) : pos;
  return (b.field ? 277 : 105) + kMapOffset[b.cat] + inc;
}

inline int last_ctx(const Block& b, int pos) {
  if (b.cat == 5) return (b.field ? 451 : 417) + last8(pos);
  int inc = b.cat == 3 ? std::min(pos, 2) : pos;
  return (b.field ? 338 : 166) + kMapOffset[b.cat] + inc;
}

inline int level_ctx(const Block& b, int bin, int gt1, int eq1) {
  int base = b.cat == 5 ? 426 : 227 + kLevelOffset[b.cat];
  if (bin == 0) return base + (gt1 != 0 ? 0 : std::min(4, 1 + eq1));
  return base + 5 + std::min(4 - (b.cat == 3 ? 1 : 0), gt1);
}

inline void encode_block(hv::CabacEncoder& enc, hv::CabacCtx* ctx, const Block& b) {
  int last = -1;
  for (int i = 0; i < b.max_coeff; ++i)
    if (b.coef[i]) last = i;
  if (b.cat != 5) enc.decision(ctx[85 + kCbfOffset[b.cat] + b.cbf_inc], last >= 0);
  if (last < 0) return;
  for (int i = 0; i < b.max_coeff - 1; ++i) {
    int sig = b.coef[i] != 0;
    enc.decision(ctx[sig_ctx(b, i)], sig);
    if (sig) {
      enc.decision(ctx[last_ctx(b, i)], i == last);
      if (i == last) break;
    }
  }
  int gt1 = 0, eq1 = 0;
  for (int i = last; i >= 0; --i) {
    if (!b.coef[i]) continue;
    int abs_m1 = std::abs(b.coef[i]) - 1;
    int prefix = std::min(abs_m1, 14);
    for (int k = 0; k < prefix; ++k) enc.decision(ctx[level_ctx(b, k, gt1, eq1)], 1);
    if (prefix < 14) enc.decision(ctx[level_ctx(b, prefix, gt1, eq1)], 0);
    if (abs_m1 >= 14) {
      int v = abs_m1 - 14, k = 0;
      while (v >= (1 << k)) {
        enc.bypass(1);
        v -= 1 << k;
        ++k;
      }
      enc.bypass(0);
      while (k--) enc.bypass((v >> k) & 1);
    }
    if (abs_m1 == 0)
      ++eq1;
    else
      ++gt1;
    enc.bypass(b.coef[i] < 0);
  }
}

// levels of a block in 4x4 raster order, or as four quadrants of the 8x8 raster
inline bool place_levels(const Block& b, int* want) {
  bool any = false;
  for (int p = 0; p < 64; ++p) want[p] = 0;
  static const int kScan4[2][16] = {{0, 1, 4, 8, 5, 2, 3, 6, 9, 12, 13, 10, 7, 11, 14, 15},
                                    {0, 4, 1, 8, 12, 5, 9, 13, 2, 6, 10, 14, 3, 7, 11, 15}};
  static const int kField8[64][2] = {
      {0, 0}, {0, 1}, {0, 2}, {1, 0}, {1, 1}, {0, 3}, {0, 4}, {1, 2}, {2, 0}, {1, 3}, {0, 5}, {0, 6}, {0, 7},
      {1, 4}, {2, 1}, {3, 0}, {2, 2}, {1, 5}, {1, 6}, {1, 7}, {2, 3}, {3, 1}, {4, 0}, {3, 2}, {2, 4}, {2, 5},
      {2, 6}, {2, 7}, {3, 3}, {4, 1}, {5, 0}, {4, 2}, {3, 4}, {3, 5}, {3, 6}, {3, 7}, {4, 3}, {5, 1}, {6, 0},
      {5, 2}, {4, 4}, {4, 5}, {4, 6}, {4, 7}, {5, 3}, {6, 1}, {6, 2}, {5, 4}, {5, 5}, {5, 6}, {5, 7}, {6, 3},
      {7, 0}, {7, 1}, {6, 4}, {6, 5}, {6, 6}, {6, 7}, {7, 2}, {7, 3}, {7, 4}, {7, 5}, {7, 6}, {7, 7}};
  for (int i = 0; i < b.max_coeff; ++i) {
    if (!b.coef[i]) continue;
    any = true;
    int place;
    if (b.cat == 5) {
      int x, y;
      if (b.field) {
        x = kField8[i][0];
        y = kField8[i][1];
      } else {
        // zig-zag along anti-diagonals
        int n = 0;
        x = y = 0;
        for (int d = 0; d < 15 && n <= i; ++d) {
          for (int t = 0; t < 8 && n <= i; ++t) {
            int xx = (d % 2) ? d - t : t, yy = d - xx;
            if (xx < 0 || xx > 7 || yy < 0 || yy > 7) continue;
            if (n == i) {
              x = xx;
              y = yy;
            }
            ++n;
          }
        }
      }
      place = 16 * (2 * (y / 4) + x / 4) + 4 * (y % 4) + x % 4;
    } else if (b.cat == 3) {
      place = i;
    } else if (b.cat == 1 || b.cat == 4) {
      place = kScan4[b.field][i + 1];
    } else {
      place = kScan4[b.field][i];
    }
    want[place] = b.coef[i];
  }
  return any;
}

}  // namespace cabac_tb
