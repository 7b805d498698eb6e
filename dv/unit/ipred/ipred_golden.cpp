#include "ipred_golden.h"

#include <cstdio>
#include <cstdlib>

namespace ipred_golden {

namespace {

int clip1(int v) { return v < 0 ? 0 : (v > 255 ? 255 : v); }

// arithmetic right shift of a possibly negative value (floor)
int asr(int v, int n) { return v >= 0 ? (v >> n) : -((-v + (1 << n) - 1) >> n); }

bool is_inter(int kind) {
  return kind == KIND_P || kind == KIND_B || kind == KIND_P_SKIP || kind == KIND_B_SKIP;
}

// clause 6.4.3, upper-left luma sample of a 4x4 block
void luma4x4_origin(int blk, int* x, int* y) {
  *x = (blk / 4 % 2) * 8 + (blk % 4 % 2) * 4;
  *y = (blk / 4 / 2) * 8 + (blk % 4 / 2) * 4;
}

[[noreturn]] void fail(const char* what, int x, int y, int blk) {
  std::fprintf(stderr, "golden: %s (macroblock %d,%d block %d)\n", what, x, y, blk);
  std::exit(2);
}

}  // namespace

Picture::Picture(int width_mbs, int height_mbs, bool mono, bool cip, bool conceal_copy, bool inter_en)
    : w_(width_mbs), h_(height_mbs), mono_(mono), cip_(cip), conceal_copy_(conceal_copy), inter_en_(inter_en) {
  luma_.assign(static_cast<size_t>(w_ * 16 * h_ * 16), 0);
  chroma_[0].assign(static_cast<size_t>(w_ * 8 * h_ * 8), 0);
  chroma_[1].assign(static_cast<size_t>(w_ * 8 * h_ * 8), 0);
  kind_.assign(static_cast<size_t>(w_ * h_), 0);
  slice_.assign(static_cast<size_t>(w_ * h_), 0);
  field_.assign(static_cast<size_t>(w_ * h_), 0);
  written_.resize(static_cast<size_t>(w_ * h_));
  stored_.resize(static_cast<size_t>(w_ * h_));
}

bool Picture::predicted(int kind) const {
  return inter_en_ && (is_inter(kind) || (kind == KIND_CONCEAL && conceal_copy_));
}

Avail Picture::avail(int x, int y, int kind, int slice) const {
  Avail av;
  if (kind == KIND_CONCEAL) {
    av.a = x > 0;
    av.b = y > 0;
    av.c = y > 0 && x + 1 < w_;
    av.d = x > 0 && y > 0;
    return av;
  }
  auto usable = [&](int k, int s) { return s == slice && k != KIND_CONCEAL && !(cip_ && is_inter(k)); };
  if (x > 0) {
    int left = y * w_ + x - 1;
    av.a = usable(kind_[left], slice_[left]);
  }
  if (y > 0) {
    const Record& above = stored_[(y - 1) * w_ + x];
    av.b = usable(above.kind, above.slice);
    if (x + 1 < w_) {
      const Record& right = stored_[(y - 1) * w_ + x + 1];
      av.c = usable(right.kind, right.slice);
    }
    if (x > 0) {
      const Record& corner = stored_[(y - 1) * w_ + x - 1];
      av.d = usable(corner.kind, corner.slice);
    }
  }
  return av;
}

void Picture::block_avail(const Avail& av, int blk, bool size8, bool* top, bool* left, bool* corner) const {
  int xo;
  int yo;
  if (size8) {
    xo = (blk % 2) * 8;
    yo = (blk / 2) * 8;
  } else {
    luma4x4_origin(blk, &xo, &yo);
  }
  *top = yo > 0 || av.b;
  *left = xo > 0 || av.a;
  if (xo > 0 && yo > 0) {
    *corner = true;
  } else if (xo > 0) {
    *corner = av.b;
  } else if (yo > 0) {
    *corner = av.a;
  } else {
    *corner = av.d;
  }
}

int Picture::picture_row(int addr, int r, int rows) const {
  if (!mbaff_) return (addr / w_) * rows + r;
  int top = 2 * rows * ((addr / 2) / w_);
  int bottom = addr & 1;
  return field_[addr] ? top + 2 * r + bottom : top + bottom * rows + r;
}

// clause 6.4.12.2, table 6-4: macroblock and location in it of a
// neighbouring location of the current macroblock, -1 outside the picture
int Picture::mbaff_locate(const Macroblock& mb, int xN, int yN, int maxW, int maxH, int* xW, int* yW) const {
  int cur = addr_of(mb.x, mb.y);
  int px = mb.x;
  int py = mb.y / 2;
  bool top = (mb.y & 1) == 0;
  bool frame = !mb.field;
  int pair_a = px > 0 ? 2 * (py * w_ + px - 1) : -1;
  int pair_b = py > 0 ? 2 * ((py - 1) * w_ + px) : -1;
  int pair_c = (py > 0 && px + 1 < w_) ? 2 * ((py - 1) * w_ + px + 1) : -1;
  int pair_d = (py > 0 && px > 0) ? 2 * ((py - 1) * w_ + px - 1) : -1;
  int n = -1;
  int yM = yN;
  if (yN > maxH - 1 || (xN > maxW - 1 && yN >= 0)) return -1;
  if (xN >= 0 && xN < maxW && yN >= 0) {
    n = cur;
  } else if (xN < 0 && yN < 0) {
    if (frame && top) {
      n = pair_d < 0 ? -1 : pair_d + 1;
    } else if (frame) {
      // the sample above the bottom macroblock's corner is pair row 15 of
      // the left pair, which is in its bottom macroblock when that is a field pair
      n = pair_a;
      if (n >= 0 && field_[n]) {
        n += 1;
        yM = (yN + maxH) >> 1;
      }
    } else if (top) {
      n = pair_d;
      if (n >= 0 && !field_[n]) {
        n += 1;
        yM = 2 * yN;
      }
    } else {
      n = pair_d < 0 ? -1 : pair_d + 1;
    }
  } else if (xN < 0) {
    n = pair_a;
    if (n < 0) return -1;
    bool a_frame = !field_[n];
    if (frame == a_frame) {
      if (!top) n += 1;
    } else if (frame) {
      int row = (top ? 0 : maxH) + yN;
      n += row & 1;
      yM = row >> 1;
    } else {
      int row = 2 * yN + (top ? 0 : 1);
      n += row >= maxH ? 1 : 0;
      yM = row % maxH;
    }
  } else if (xN < maxW) {
    if (frame && !top) {
      n = cur - 1;
    } else if (!frame && top) {
      n = pair_b;
      if (n >= 0 && !field_[n]) {
        n += 1;
        yM = 2 * yN;
      }
    } else {
      n = pair_b < 0 ? -1 : pair_b + 1;
    }
  } else {
    if (frame && !top) {
      n = -1;
    } else if (!frame && top) {
      n = pair_c;
      if (n >= 0 && !field_[n]) {
        n += 1;
        yM = 2 * yN;
      }
    } else {
      n = pair_c < 0 ? -1 : pair_c + 1;
    }
  }
  *xW = (xN + maxW) % maxW;
  *yW = (yM + maxH) % maxH;
  return n;
}

// comp -1 for luma
Picture::Sample Picture::mbaff_nb(const Macroblock& mb, int comp, int xN, int yN) const {
  int rows = comp < 0 ? 16 : 8;
  int xW = 0;
  int yW = 0;
  int n = mbaff_locate(mb, xN, yN, rows, rows, &xW, &yW);
  int cur = addr_of(mb.x, mb.y);
  if (n < 0) return {false, 0};
  if (n == cur) {
    if (comp >= 0 || mb_ != &mb || !decoded_[yW][xW]) return {false, 0};
    return {true, rec_luma_[yW][xW]};
  }
  bool ok = mb.kind == KIND_CONCEAL ||
            (slice_[n] == mb.slice && kind_[n] != KIND_CONCEAL && !(cip_ && is_inter(kind_[n])));
  if (!ok) return {false, 0};
  int px = (n / 2) % w_;
  int row = picture_row(n, yW, rows);
  if (comp < 0) return {true, luma_[static_cast<size_t>(row * w_ * 16 + px * 16 + xW)]};
  return {true, chroma_[comp][static_cast<size_t>(row * w_ * 8 + px * 8 + xW)]};
}

void Picture::mbaff_block_avail(const Macroblock& mb, int blk, bool size8, bool* top, bool* left, bool* corner,
                                bool* right) const {
  int n = size8 ? 8 : 4;
  int xo;
  int yo;
  if (size8) {
    xo = (blk % 2) * 8;
    yo = (blk / 2) * 8;
  } else {
    luma4x4_origin(blk, &xo, &yo);
  }
  *top = yo > 0;
  *left = xo > 0;
  if (yo == 0) {
    *top = true;
    for (int k = 0; k < n; k++) *top = *top && mbaff_nb(mb, -1, xo + k, -1).avail;
  }
  if (xo == 0) {
    *left = true;
    for (int k = 0; k < n; k++) *left = *left && mbaff_nb(mb, -1, -1, yo + k).avail;
  }
  *corner = (xo > 0 && yo > 0) || mbaff_nb(mb, -1, xo - 1, yo - 1).avail;
  *right = yo == 0 && xo + n >= 16 && mbaff_nb(mb, -1, xo + n, -1).avail;
}

Avail Picture::mbaff_mb_avail(const Macroblock& mb, bool chroma) const {
  int comp = chroma ? 0 : -1;
  int n = chroma ? 8 : 16;
  Avail av;
  av.a = true;
  av.b = true;
  for (int k = 0; k < n; k++) {
    av.a = av.a && mbaff_nb(mb, comp, -1, k).avail;
    av.b = av.b && mbaff_nb(mb, comp, k, -1).avail;
  }
  av.c = mbaff_nb(mb, -1, 16, -1).avail;
  av.d = mbaff_nb(mb, comp, -1, -1).avail;
  return av;
}

// clause 6.4.12 for luma locations relative to the macroblock
Picture::Sample Picture::luma_nb(int xN, int yN) const {
  if (mbaff_) return mbaff_nb(*mb_, -1, xN, yN);
  Source src;
  if (xN < 0 && yN < 0) {
    src = SRC_D;
  } else if (xN < 0 && yN < 16) {
    src = SRC_A;
  } else if (xN < 16 && yN < 0) {
    src = SRC_B;
  } else if (xN < 16 && yN < 16) {
    src = SRC_CURR;
  } else if (yN < 0) {
    src = SRC_C;
  } else {
    src = SRC_NONE;
  }
  int x = mb_->x;
  int y = mb_->y;
  switch (src) {
    case SRC_A:
      if (!av_.a) return {false, 0};
      return {true, luma_[static_cast<size_t>((y * 16 + yN) * w_ * 16 + x * 16 - 1)]};
    case SRC_B:
      if (!av_.b) return {false, 0};
      return {true, stored_[(y - 1) * w_ + x].luma_last[xN]};
    case SRC_C:
      if (!av_.c) return {false, 0};
      return {true, stored_[(y - 1) * w_ + x + 1].luma_last[xN - 16]};
    case SRC_D:
      if (!av_.d) return {false, 0};
      return {true, stored_[(y - 1) * w_ + x - 1].luma_last[15]};
    case SRC_CURR:
      if (!decoded_[yN][xN]) return {false, 0};
      return {true, rec_luma_[yN][xN]};
    default:
      return {false, 0};
  }
}

Picture::Sample Picture::chroma_nb(int comp, int xN, int yN) const {
  if (mbaff_) return mbaff_nb(*mb_, comp, xN, yN);
  int x = mb_->x;
  int y = mb_->y;
  if (xN < 0 && yN < 0) {
    if (!av_.d) return {false, 0};
    return {true, stored_[(y - 1) * w_ + x - 1].chroma_last[14 + comp]};
  }
  if (xN < 0 && yN < 8) {
    if (!av_.a) return {false, 0};
    return {true, chroma_[comp][static_cast<size_t>((y * 8 + yN) * w_ * 8 + x * 8 - 1)]};
  }
  if (xN >= 0 && xN < 8 && yN < 0) {
    if (!av_.b) return {false, 0};
    return {true, stored_[(y - 1) * w_ + x].chroma_last[2 * xN + comp]};
  }
  return {false, 0};
}

// clause 8.3.1.2
void Picture::intra4x4(int blk, int mode) {
  int xo;
  int yo;
  luma4x4_origin(blk, &xo, &yo);
  Sample top[9];  // p[x,-1] for x = -1..7 at index x+1
  Sample left[4];
  for (int x = -1; x < 8; x++) {
    top[x + 1] = luma_nb(xo + x, yo - 1);
    if (x > 3 && (blk == 3 || blk == 11)) top[x + 1].avail = false;
  }
  for (int y = 0; y < 4; y++) left[y] = luma_nb(xo - 1, yo + y);
  if (!top[5].avail && top[4].avail) {
    for (int x = 4; x < 8; x++) top[x + 1] = top[4];
  }
  auto p = [&](int x, int y) -> int {
    const Sample& s = (y < 0) ? top[x + 1] : left[y];
    if (x >= 0 && y >= 0) fail("sample inside the block", mb_->x, mb_->y, blk);
    if (!s.avail) fail("4x4 mode reads an unavailable sample", mb_->x, mb_->y, blk);
    return s.value;
  };
  bool top_ok = top[1].avail && top[2].avail && top[3].avail && top[4].avail;
  bool left_ok = left[0].avail && left[1].avail && left[2].avail && left[3].avail;
  for (int y = 0; y < 4; y++) {
    for (int x = 0; x < 4; x++) {
      int v = 0;
      switch (mode) {
        case 0:
          v = p(x, -1);
          break;
        case 1:
          v = p(-1, y);
          break;
        case 2:
          if (top_ok && left_ok) {
            v = (p(0, -1) + p(1, -1) + p(2, -1) + p(3, -1) + p(-1, 0) + p(-1, 1) + p(-1, 2) + p(-1, 3) + 4) >> 3;
          } else if (left_ok) {
            v = (p(-1, 0) + p(-1, 1) + p(-1, 2) + p(-1, 3) + 2) >> 2;
          } else if (top_ok) {
            v = (p(0, -1) + p(1, -1) + p(2, -1) + p(3, -1) + 2) >> 2;
          } else {
            v = 128;
          }
          break;
        case 3:
          if (x == 3 && y == 3) {
            v = (p(6, -1) + 3 * p(7, -1) + 2) >> 2;
          } else {
            v = (p(x + y, -1) + 2 * p(x + y + 1, -1) + p(x + y + 2, -1) + 2) >> 2;
          }
          break;
        case 4:
          if (x > y) {
            v = (p(x - y - 2, -1) + 2 * p(x - y - 1, -1) + p(x - y, -1) + 2) >> 2;
          } else if (x < y) {
            v = (p(-1, y - x - 2) + 2 * p(-1, y - x - 1) + p(-1, y - x) + 2) >> 2;
          } else {
            v = (p(0, -1) + 2 * p(-1, -1) + p(-1, 0) + 2) >> 2;
          }
          break;
        case 5: {
          int z = 2 * x - y;
          if (z >= 0 && z % 2 == 0) {
            v = (p(x - (y >> 1) - 1, -1) + p(x - (y >> 1), -1) + 1) >> 1;
          } else if (z >= 0) {
            v = (p(x - (y >> 1) - 2, -1) + 2 * p(x - (y >> 1) - 1, -1) + p(x - (y >> 1), -1) + 2) >> 2;
          } else if (z == -1) {
            v = (p(-1, 0) + 2 * p(-1, -1) + p(0, -1) + 2) >> 2;
          } else {
            v = (p(-1, y - 1) + 2 * p(-1, y - 2) + p(-1, y - 3) + 2) >> 2;
          }
          break;
        }
        case 6: {
          int z = 2 * y - x;
          if (z >= 0 && z % 2 == 0) {
            v = (p(-1, y - (x >> 1) - 1) + p(-1, y - (x >> 1)) + 1) >> 1;
          } else if (z >= 0) {
            v = (p(-1, y - (x >> 1) - 2) + 2 * p(-1, y - (x >> 1) - 1) + p(-1, y - (x >> 1)) + 2) >> 2;
          } else if (z == -1) {
            v = (p(-1, 0) + 2 * p(-1, -1) + p(0, -1) + 2) >> 2;
          } else {
            v = (p(x - 1, -1) + 2 * p(x - 2, -1) + p(x - 3, -1) + 2) >> 2;
          }
          break;
        }
        case 7:
          if (y % 2 == 0) {
            v = (p(x + (y >> 1), -1) + p(x + (y >> 1) + 1, -1) + 1) >> 1;
          } else {
            v = (p(x + (y >> 1), -1) + 2 * p(x + (y >> 1) + 1, -1) + p(x + (y >> 1) + 2, -1) + 2) >> 2;
          }
          break;
        case 8: {
          int z = x + 2 * y;
          if (z < 5 && z % 2 == 0) {
            v = (p(-1, y + (x >> 1)) + p(-1, y + (x >> 1) + 1) + 1) >> 1;
          } else if (z < 5) {
            v = (p(-1, y + (x >> 1)) + 2 * p(-1, y + (x >> 1) + 1) + p(-1, y + (x >> 1) + 2) + 2) >> 2;
          } else if (z == 5) {
            v = (p(-1, 2) + 3 * p(-1, 3) + 2) >> 2;
          } else {
            v = p(-1, 3);
          }
          break;
        }
        default:
          fail("bad 4x4 mode", mb_->x, mb_->y, blk);
      }
      pred_luma_[yo + y][xo + x] = v;
    }
  }
}

// clause 8.3.2.2 with the reference filter of 8.3.2.2.1
void Picture::intra8x8(int blk, int mode) {
  int xo = (blk % 2) * 8;
  int yo = (blk / 2) * 8;
  Sample top[17];  // p[x,-1] for x = -1..15 at index x+1
  Sample left[8];
  for (int x = -1; x < 16; x++) top[x + 1] = luma_nb(xo + x, yo - 1);
  for (int y = 0; y < 8; y++) left[y] = luma_nb(xo - 1, yo + y);
  if (!top[9].avail && top[8].avail) {
    for (int x = 8; x < 16; x++) top[x + 1] = top[8];
  }
  bool top_ok = true;
  for (int x = 0; x < 16; x++) top_ok = top_ok && top[x + 1].avail;
  bool top8_ok = true;
  for (int x = 0; x < 8; x++) top8_ok = top8_ok && top[x + 1].avail;
  bool left_ok = true;
  for (int y = 0; y < 8; y++) left_ok = left_ok && left[y].avail;
  bool corner_ok = top[0].avail;
  if (top8_ok != top_ok) fail("top row partly available", mb_->x, mb_->y, blk);

  // filtered samples, valid only where the source is available
  int ft[17];
  int fl[8];
  int pt[17];
  int pl[8];
  for (int x = -1; x < 16; x++) pt[x + 1] = top[x + 1].value;
  for (int y = 0; y < 8; y++) pl[y] = left[y].value;
  if (top_ok) {
    ft[1] = corner_ok ? (pt[0] + 2 * pt[1] + pt[2] + 2) >> 2 : (3 * pt[1] + pt[2] + 2) >> 2;
    for (int x = 1; x < 15; x++) ft[x + 1] = (pt[x] + 2 * pt[x + 1] + pt[x + 2] + 2) >> 2;
    ft[16] = (pt[15] + 3 * pt[16] + 2) >> 2;
  }
  if (corner_ok) {
    if (!top_ok || !left_ok) {
      if (top_ok) {
        ft[0] = (3 * pt[0] + pt[1] + 2) >> 2;
      } else if (left_ok) {
        ft[0] = (3 * pt[0] + pl[0] + 2) >> 2;
      } else {
        ft[0] = pt[0];
      }
    } else {
      ft[0] = (pt[1] + 2 * pt[0] + pl[0] + 2) >> 2;
    }
  }
  if (left_ok) {
    fl[0] = corner_ok ? (pt[0] + 2 * pl[0] + pl[1] + 2) >> 2 : (3 * pl[0] + pl[1] + 2) >> 2;
    for (int y = 1; y < 7; y++) fl[y] = (pl[y - 1] + 2 * pl[y] + pl[y + 1] + 2) >> 2;
    fl[7] = (pl[6] + 3 * pl[7] + 2) >> 2;
  }
  auto p = [&](int x, int y) -> int {
    if (y < 0 && x < 0) {
      if (!corner_ok) fail("8x8 mode reads an unavailable corner", mb_->x, mb_->y, blk);
      return ft[0];
    }
    if (y < 0) {
      if (!top_ok) fail("8x8 mode reads an unavailable top", mb_->x, mb_->y, blk);
      return ft[x + 1];
    }
    if (x >= 0 || !left_ok) fail("8x8 mode reads an unavailable left", mb_->x, mb_->y, blk);
    return fl[y];
  };
  for (int y = 0; y < 8; y++) {
    for (int x = 0; x < 8; x++) {
      int v = 0;
      switch (mode) {
        case 0:
          v = p(x, -1);
          break;
        case 1:
          v = p(-1, y);
          break;
        case 2: {
          int st = 0;
          int sl = 0;
          if (top8_ok)
            for (int k = 0; k < 8; k++) st += p(k, -1);
          if (left_ok)
            for (int k = 0; k < 8; k++) sl += p(-1, k);
          if (top8_ok && left_ok) {
            v = (st + sl + 8) >> 4;
          } else if (left_ok) {
            v = (sl + 4) >> 3;
          } else if (top8_ok) {
            v = (st + 4) >> 3;
          } else {
            v = 128;
          }
          break;
        }
        case 3:
          if (x == 7 && y == 7) {
            v = (p(14, -1) + 3 * p(15, -1) + 2) >> 2;
          } else {
            v = (p(x + y, -1) + 2 * p(x + y + 1, -1) + p(x + y + 2, -1) + 2) >> 2;
          }
          break;
        case 4:
          if (x > y) {
            v = (p(x - y - 2, -1) + 2 * p(x - y - 1, -1) + p(x - y, -1) + 2) >> 2;
          } else if (x < y) {
            v = (p(-1, y - x - 2) + 2 * p(-1, y - x - 1) + p(-1, y - x) + 2) >> 2;
          } else {
            v = (p(0, -1) + 2 * p(-1, -1) + p(-1, 0) + 2) >> 2;
          }
          break;
        case 5: {
          int z = 2 * x - y;
          if (z >= 0 && z % 2 == 0) {
            v = (p(x - (y >> 1) - 1, -1) + p(x - (y >> 1), -1) + 1) >> 1;
          } else if (z >= 0) {
            v = (p(x - (y >> 1) - 2, -1) + 2 * p(x - (y >> 1) - 1, -1) + p(x - (y >> 1), -1) + 2) >> 2;
          } else if (z == -1) {
            v = (p(-1, 0) + 2 * p(-1, -1) + p(0, -1) + 2) >> 2;
          } else {
            v = (p(-1, y - 2 * x - 1) + 2 * p(-1, y - 2 * x - 2) + p(-1, y - 2 * x - 3) + 2) >> 2;
          }
          break;
        }
        case 6: {
          int z = 2 * y - x;
          if (z >= 0 && z % 2 == 0) {
            v = (p(-1, y - (x >> 1) - 1) + p(-1, y - (x >> 1)) + 1) >> 1;
          } else if (z >= 0) {
            v = (p(-1, y - (x >> 1) - 2) + 2 * p(-1, y - (x >> 1) - 1) + p(-1, y - (x >> 1)) + 2) >> 2;
          } else if (z == -1) {
            v = (p(-1, 0) + 2 * p(-1, -1) + p(0, -1) + 2) >> 2;
          } else {
            v = (p(x - 2 * y - 1, -1) + 2 * p(x - 2 * y - 2, -1) + p(x - 2 * y - 3, -1) + 2) >> 2;
          }
          break;
        }
        case 7:
          if (y % 2 == 0) {
            v = (p(x + (y >> 1), -1) + p(x + (y >> 1) + 1, -1) + 1) >> 1;
          } else {
            v = (p(x + (y >> 1), -1) + 2 * p(x + (y >> 1) + 1, -1) + p(x + (y >> 1) + 2, -1) + 2) >> 2;
          }
          break;
        case 8: {
          int z = x + 2 * y;
          if (z < 13 && z % 2 == 0) {
            v = (p(-1, y + (x >> 1)) + p(-1, y + (x >> 1) + 1) + 1) >> 1;
          } else if (z < 13) {
            v = (p(-1, y + (x >> 1)) + 2 * p(-1, y + (x >> 1) + 1) + p(-1, y + (x >> 1) + 2) + 2) >> 2;
          } else if (z == 13) {
            v = (p(-1, 6) + 3 * p(-1, 7) + 2) >> 2;
          } else {
            v = p(-1, 7);
          }
          break;
        }
        default:
          fail("bad 8x8 mode", mb_->x, mb_->y, blk);
      }
      pred_luma_[yo + y][xo + x] = v;
    }
  }
}

// clause 8.3.3
void Picture::intra16x16(int mode) {
  Sample top[17];
  Sample left[16];
  for (int x = -1; x < 16; x++) top[x + 1] = luma_nb(x, -1);
  for (int y = 0; y < 16; y++) left[y] = luma_nb(-1, y);
  bool top_ok = true;
  bool left_ok = true;
  for (int k = 0; k < 16; k++) {
    top_ok = top_ok && top[k + 1].avail;
    left_ok = left_ok && left[k].avail;
  }
  auto p = [&](int x, int y) -> int {
    const Sample& s = (y < 0) ? top[x + 1] : left[y];
    if (!s.avail) fail("16x16 mode reads an unavailable sample", mb_->x, mb_->y, -1);
    return s.value;
  };
  int dc = 128;
  if (mode == 2) {
    int st = 0;
    int sl = 0;
    for (int k = 0; k < 16; k++) {
      if (top_ok) st += p(k, -1);
      if (left_ok) sl += p(-1, k);
    }
    if (top_ok && left_ok) {
      dc = (st + sl + 16) >> 5;
    } else if (left_ok) {
      dc = (sl + 8) >> 4;
    } else if (top_ok) {
      dc = (st + 8) >> 4;
    }
  }
  int a = 0;
  int b = 0;
  int c = 0;
  if (mode == 3) {
    int hsum = 0;
    int vsum = 0;
    for (int k = 0; k < 8; k++) {
      hsum += (k + 1) * (p(8 + k, -1) - p(6 - k, -1));
      vsum += (k + 1) * (p(-1, 8 + k) - p(-1, 6 - k));
    }
    a = 16 * (p(-1, 15) + p(15, -1));
    b = asr(5 * hsum + 32, 6);
    c = asr(5 * vsum + 32, 6);
  }
  for (int y = 0; y < 16; y++) {
    for (int x = 0; x < 16; x++) {
      switch (mode) {
        case 0:
          pred_luma_[y][x] = p(x, -1);
          break;
        case 1:
          pred_luma_[y][x] = p(-1, y);
          break;
        case 2:
          pred_luma_[y][x] = dc;
          break;
        default:
          pred_luma_[y][x] = clip1(asr(a + b * (x - 7) + c * (y - 7) + 16, 5));
          break;
      }
    }
  }
}

// clause 8.3.4 for 4:2:0
void Picture::chroma(int comp, int mode) {
  Sample top[9];
  Sample left[8];
  for (int x = -1; x < 8; x++) top[x + 1] = chroma_nb(comp, x, -1);
  for (int y = 0; y < 8; y++) left[y] = chroma_nb(comp, -1, y);
  auto p = [&](int x, int y) -> int {
    const Sample& s = (y < 0) ? top[x + 1] : left[y];
    if (!s.avail) fail("chroma mode reads an unavailable sample", mb_->x, mb_->y, comp);
    return s.value;
  };
  if (mode == 0) {
    for (int blk = 0; blk < 4; blk++) {
      int xo = 4 * (blk % 2);
      int yo = 4 * (blk / 2);
      bool top_ok = true;
      bool left_ok = true;
      int st = 0;
      int sl = 0;
      for (int k = 0; k < 4; k++) {
        top_ok = top_ok && top[xo + k + 1].avail;
        left_ok = left_ok && left[yo + k].avail;
      }
      for (int k = 0; k < 4; k++) {
        if (top_ok) st += p(xo + k, -1);
        if (left_ok) sl += p(-1, yo + k);
      }
      int v = 128;
      if ((xo == 0 && yo == 0) || (xo > 0 && yo > 0)) {
        if (top_ok && left_ok) {
          v = (st + sl + 4) >> 3;
        } else if (left_ok) {
          v = (sl + 2) >> 2;
        } else if (top_ok) {
          v = (st + 2) >> 2;
        }
      } else if (xo > 0 && yo == 0) {
        if (top_ok) {
          v = (st + 2) >> 2;
        } else if (left_ok) {
          v = (sl + 2) >> 2;
        }
      } else {
        if (left_ok) {
          v = (sl + 2) >> 2;
        } else if (top_ok) {
          v = (st + 2) >> 2;
        }
      }
      for (int y = 0; y < 4; y++)
        for (int x = 0; x < 4; x++) pred_chroma_[comp][yo + y][xo + x] = v;
    }
    return;
  }
  int a = 0;
  int b = 0;
  int c = 0;
  if (mode == 3) {
    int hsum = 0;
    int vsum = 0;
    for (int k = 0; k < 4; k++) {
      hsum += (k + 1) * (p(4 + k, -1) - p(2 - k, -1));
      vsum += (k + 1) * (p(-1, 4 + k) - p(-1, 2 - k));
    }
    a = 16 * (p(-1, 7) + p(7, -1));
    b = asr(34 * hsum + 32, 6);
    c = asr(34 * vsum + 32, 6);
  }
  for (int y = 0; y < 8; y++) {
    for (int x = 0; x < 8; x++) {
      switch (mode) {
        case 1:
          pred_chroma_[comp][y][x] = p(-1, y);
          break;
        case 2:
          pred_chroma_[comp][y][x] = p(x, -1);
          break;
        default:
          pred_chroma_[comp][y][x] = clip1(asr(a + b * (x - 3) + c * (y - 3) + 16, 5));
          break;
      }
    }
  }
}

std::array<Block, 24> Picture::decode(const Macroblock& mb) {
  mb_ = &mb;
  av_ = avail(mb.x, mb.y, mb.kind, mb.slice);
  for (int y = 0; y < 16; y++)
    for (int x = 0; x < 16; x++) decoded_[y][x] = false;

  auto residual = [&](int blk, int k) -> int {
    if (mb.kind == KIND_CONCEAL || !((mb.res_sent >> blk) & 1u)) return 0;
    return mb.res[blk][k];
  };

  // luma
  switch (mb.kind) {
    case KIND_I4X4:
      for (int blk = 0; blk < 16; blk++) {
        intra4x4(blk, mb.modes[blk]);
        int xo;
        int yo;
        luma4x4_origin(blk, &xo, &yo);
        for (int y = 0; y < 4; y++) {
          for (int x = 0; x < 4; x++) {
            rec_luma_[yo + y][xo + x] = static_cast<uint8_t>(clip1(pred_luma_[yo + y][xo + x] + residual(blk, 4 * y + x)));
            decoded_[yo + y][xo + x] = true;
          }
        }
      }
      break;
    case KIND_I8X8:
      for (int b8 = 0; b8 < 4; b8++) {
        intra8x8(b8, mb.modes[4 * b8]);
        for (int q = 0; q < 4; q++) {
          int blk = 4 * b8 + q;
          int xo;
          int yo;
          luma4x4_origin(blk, &xo, &yo);
          for (int y = 0; y < 4; y++) {
            for (int x = 0; x < 4; x++) {
              rec_luma_[yo + y][xo + x] = static_cast<uint8_t>(clip1(pred_luma_[yo + y][xo + x] + residual(blk, 4 * y + x)));
              decoded_[yo + y][xo + x] = true;
            }
          }
        }
      }
      break;
    default:
      if (predicted(mb.kind)) {
        for (int blk = 0; blk < 16; blk++) {
          int xo;
          int yo;
          luma4x4_origin(blk, &xo, &yo);
          for (int k = 0; k < 16; k++) pred_luma_[yo + k / 4][xo + k % 4] = mb.pred[blk][k];
        }
      } else if (mb.kind == KIND_I16X16) {
        intra16x16(mb.i16_mode);
      } else if (mb.kind == KIND_CONCEAL) {
        intra16x16(2);
      } else {
        // I_PCM, and inter with the links tied off
        for (int y = 0; y < 16; y++)
          for (int x = 0; x < 16; x++) pred_luma_[y][x] = 0;
      }
      for (int blk = 0; blk < 16; blk++) {
        int xo;
        int yo;
        luma4x4_origin(blk, &xo, &yo);
        for (int y = 0; y < 4; y++)
          for (int x = 0; x < 4; x++)
            rec_luma_[yo + y][xo + x] = static_cast<uint8_t>(clip1(pred_luma_[yo + y][xo + x] + residual(blk, 4 * y + x)));
      }
      break;
  }

  // chroma
  for (int comp = 0; comp < 2; comp++) {
    bool intra = mb.kind == KIND_I4X4 || mb.kind == KIND_I8X8 || mb.kind == KIND_I16X16;
    if (mono_) {
      for (int y = 0; y < 8; y++)
        for (int x = 0; x < 8; x++) rec_chroma_[comp][y][x] = 128;
      continue;
    }
    if (intra) {
      chroma(comp, mb.chroma_mode);
    } else if (predicted(mb.kind)) {
      for (int cb = 0; cb < 4; cb++)
        for (int k = 0; k < 16; k++) pred_chroma_[comp][4 * (cb / 2) + k / 4][4 * (cb % 2) + k % 4] = mb.pred[16 + 4 * comp + cb][k];
    } else if (mb.kind == KIND_CONCEAL) {
      chroma(comp, 0);
    } else {
      for (int y = 0; y < 8; y++)
        for (int x = 0; x < 8; x++) pred_chroma_[comp][y][x] = 0;
    }
    for (int cb = 0; cb < 4; cb++) {
      int blk = 16 + 4 * comp + cb;
      int xo = 4 * (cb % 2);
      int yo = 4 * (cb / 2);
      for (int y = 0; y < 4; y++)
        for (int x = 0; x < 4; x++)
          rec_chroma_[comp][yo + y][xo + x] =
              static_cast<uint8_t>(clip1(pred_chroma_[comp][yo + y][xo + x] + residual(blk, 4 * y + x)));
    }
  }

  // store into the picture
  int index = addr_of(mb.x, mb.y);
  field_[index] = mb.field;
  for (int y = 0; y < 16; y++)
    for (int x = 0; x < 16; x++)
      luma_[static_cast<size_t>(picture_row(index, y, 16) * w_ * 16 + mb.x * 16 + x)] = rec_luma_[y][x];
  for (int comp = 0; comp < 2; comp++)
    for (int y = 0; y < 8; y++)
      for (int x = 0; x < 8; x++)
        chroma_[comp][static_cast<size_t>(picture_row(index, y, 8) * w_ * 8 + mb.x * 8 + x)] = rec_chroma_[comp][y][x];
  kind_[index] = mb.kind;
  slice_[index] = mb.slice;

  Record& rec = written_[index];
  rec.kind = mb.kind;
  rec.slice = mb.slice;
  rec.field = mb.field;
  for (int x = 0; x < 16; x++) {
    rec.luma_last[x] = rec_luma_[15][x];
    rec.luma_prev[x] = rec_luma_[14][x];
  }
  for (int x = 0; x < 8; x++) {
    for (int comp = 0; comp < 2; comp++) {
      rec.chroma_last[2 * x + comp] = rec_chroma_[comp][7][x];
      rec.chroma_prev[2 * x + comp] = rec_chroma_[comp][6][x];
    }
  }
  stored_[index] = rec;

  std::array<Block, 24> out;
  for (int blk = 0; blk < 16; blk++) {
    int xo;
    int yo;
    luma4x4_origin(blk, &xo, &yo);
    for (int k = 0; k < 16; k++) out[blk][k] = rec_luma_[yo + k / 4][xo + k % 4];
  }
  for (int comp = 0; comp < 2; comp++) {
    for (int cb = 0; cb < 4; cb++) {
      int xo = 4 * (cb % 2);
      int yo = 4 * (cb / 2);
      for (int k = 0; k < 16; k++) out[16 + 4 * comp + cb][k] = rec_chroma_[comp][yo + k / 4][xo + k % 4];
    }
  }
  mb_ = nullptr;
  return out;
}

}  // namespace ipred_golden
