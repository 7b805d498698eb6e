#include "hv_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "hv_tables.h"

namespace hv {

namespace {

inline int clip3(int lo, int hi, int v) { return v < lo ? lo : v > hi ? hi : v; }
inline int clip1(int v) { return v < 0 ? 0 : v > 255 ? 255 : v; }
inline int sat_res(int v) { return v < -256 ? -256 : v > 255 ? 255 : v; }
// Clamp dequantised values to keep damaged streams from overflowing the
// transform. Conforming streams never come near the bound.
inline int dq(int64_t v) { return v < -(1 << 26) ? -(1 << 26) : v > (1 << 26) ? (1 << 26) : (int)v; }

// luma4x4BlkIdx to upper-left sample, clause 6.4.3
const int kBlkX[16] = {0, 4, 0, 4, 8, 12, 8, 12, 0, 4, 0, 4, 8, 12, 8, 12};
const int kBlkY[16] = {0, 0, 4, 4, 0, 0, 4, 4, 8, 8, 12, 12, 8, 8, 12, 12};
inline int blk_index(int x, int y) { return 8 * (y / 8) + 4 * (x / 8) + 2 * ((y % 8) / 4) + ((x % 8) / 4); }

}  // namespace

// 4x4 inverse transform, clause 8.5.12.2
void idct4x4(const int* d, int* r) {
  int f[16], g[16];
  for (int i = 0; i < 4; ++i) {
    const int* di = d + 4 * i;
    int e0 = di[0] + di[2], e1 = di[0] - di[2];
    int e2 = (di[1] >> 1) - di[3], e3 = di[1] + (di[3] >> 1);
    f[4 * i + 0] = e0 + e3;
    f[4 * i + 1] = e1 + e2;
    f[4 * i + 2] = e1 - e2;
    f[4 * i + 3] = e0 - e3;
  }
  for (int j = 0; j < 4; ++j) {
    int f0 = f[j], f1 = f[4 + j], f2 = f[8 + j], f3 = f[12 + j];
    int g0 = f0 + f2, g1 = f0 - f2, g2 = (f1 >> 1) - f3, g3 = f1 + (f3 >> 1);
    g[j] = g0 + g3;
    g[4 + j] = g1 + g2;
    g[8 + j] = g1 - g2;
    g[12 + j] = g0 - g3;
  }
  for (int k = 0; k < 16; ++k) r[k] = (g[k] + 32) >> 6;
}

// 8x8 inverse transform, clause 8.5.13.2
static void idct8_1d(const int* in, int stride, int* out, int ostride) {
  int d0 = in[0], d1 = in[stride], d2 = in[2 * stride], d3 = in[3 * stride];
  int d4 = in[4 * stride], d5 = in[5 * stride], d6 = in[6 * stride], d7 = in[7 * stride];
  int a0 = d0 + d4, a4 = d0 - d4, a2 = (d2 >> 1) - d6, a6 = d2 + (d6 >> 1);
  int b0 = a0 + a6, b2 = a4 + a2, b4 = a4 - a2, b6 = a0 - a6;
  int a1 = -d3 + d5 - d7 - (d7 >> 1);
  int a3 = d1 + d7 - d3 - (d3 >> 1);
  int a5 = -d1 + d7 + d5 + (d5 >> 1);
  int a7 = d3 + d5 + d1 + (d1 >> 1);
  int b1 = a1 + (a7 >> 2), b7 = a7 - (a1 >> 2), b3 = a3 + (a5 >> 2), b5 = (a3 >> 2) - a5;
  out[0] = b0 + b7;
  out[ostride] = b2 + b5;
  out[2 * ostride] = b4 + b3;
  out[3 * ostride] = b6 + b1;
  out[4 * ostride] = b6 - b1;
  out[5 * ostride] = b4 - b3;
  out[6 * ostride] = b2 - b5;
  out[7 * ostride] = b0 - b7;
}

void idct8x8(const int* d, int* r) {
  int g[64], h[64];
  for (int i = 0; i < 8; ++i) idct8_1d(d + 8 * i, 1, g + 8 * i, 1);
  for (int j = 0; j < 8; ++j) idct8_1d(g + j, 8, h + j, 8);
  for (int k = 0; k < 64; ++k) r[k] = (h[k] + 32) >> 6;
}

namespace {

// Intra 4x4 and 8x8 prediction, clauses 8.3.1.2 and 8.3.2.2. Element 0 of
// topa and lefta holds p[-1, -1], topa[1 + x] holds p[x, -1] and
// lefta[1 + y] holds p[-1, y].
void pred_nxn(int N, int mode, const int* topa, const int* lefta, bool has_top, bool has_left, int* pred) {
  auto T = [&](int x) { return topa[x + 1]; };
  auto L = [&](int y) { return lefta[y + 1]; };
  int sh = N == 4 ? 2 : 3;
  for (int y = 0; y < N; ++y)
    for (int x = 0; x < N; ++x) {
      int v = 0;
      switch (mode) {
        case 0: v = T(x); break;
        case 1: v = L(y); break;
        case 2: {
          int s = 0;
          if (has_top && has_left) {
            for (int k = 0; k < N; ++k) s += T(k) + L(k);
            v = (s + N) >> (sh + 1);
          } else if (has_left) {
            for (int k = 0; k < N; ++k) s += L(k);
            v = (s + N / 2) >> sh;
          } else if (has_top) {
            for (int k = 0; k < N; ++k) s += T(k);
            v = (s + N / 2) >> sh;
          } else {
            v = 128;
          }
          break;
        }
        case 3:
          if (x == N - 1 && y == N - 1)
            v = (T(2 * N - 2) + 3 * T(2 * N - 1) + 2) >> 2;
          else
            v = (T(x + y) + 2 * T(x + y + 1) + T(x + y + 2) + 2) >> 2;
          break;
        case 4:
          if (x > y)
            v = (T(x - y - 2) + 2 * T(x - y - 1) + T(x - y) + 2) >> 2;
          else if (x < y)
            v = (L(y - x - 2) + 2 * L(y - x - 1) + L(y - x) + 2) >> 2;
          else
            v = (T(0) + 2 * T(-1) + L(0) + 2) >> 2;
          break;
        case 5: {
          int z = 2 * x - y;
          if (z >= 0 && (z & 1) == 0)
            v = (T(x - (y >> 1) - 1) + T(x - (y >> 1)) + 1) >> 1;
          else if (z >= 0)
            v = (T(x - (y >> 1) - 2) + 2 * T(x - (y >> 1) - 1) + T(x - (y >> 1)) + 2) >> 2;
          else if (z == -1)
            v = (L(0) + 2 * L(-1) + T(0) + 2) >> 2;
          else
            v = (L(y - 2 * x - 1) + 2 * L(y - 2 * x - 2) + L(y - 2 * x - 3) + 2) >> 2;
          break;
        }
        case 6: {
          int z = 2 * y - x;
          if (z >= 0 && (z & 1) == 0)
            v = (L(y - (x >> 1) - 1) + L(y - (x >> 1)) + 1) >> 1;
          else if (z >= 0)
            v = (L(y - (x >> 1) - 2) + 2 * L(y - (x >> 1) - 1) + L(y - (x >> 1)) + 2) >> 2;
          else if (z == -1)
            v = (L(0) + 2 * L(-1) + T(0) + 2) >> 2;
          else
            v = (T(x - 2 * y - 1) + 2 * T(x - 2 * y - 2) + T(x - 2 * y - 3) + 2) >> 2;
          break;
        }
        case 7:
          if ((y & 1) == 0)
            v = (T(x + (y >> 1)) + T(x + (y >> 1) + 1) + 1) >> 1;
          else
            v = (T(x + (y >> 1)) + 2 * T(x + (y >> 1) + 1) + T(x + (y >> 1) + 2) + 2) >> 2;
          break;
        case 8: {
          int z = x + 2 * y;
          int zmax = 2 * N - 3;
          if (z < zmax && (z & 1) == 0)
            v = (L(y + (x >> 1)) + L(y + (x >> 1) + 1) + 1) >> 1;
          else if (z < zmax)
            v = (L(y + (x >> 1)) + 2 * L(y + (x >> 1) + 1) + L(y + (x >> 1) + 2) + 2) >> 2;
          else if (z == zmax)
            v = (L(N - 2) + 3 * L(N - 1) + 2) >> 2;
          else
            v = L(N - 1);
          break;
        }
      }
      pred[y * N + x] = v;
    }
}

// samples a mode needs
bool mode_needs_top(int m) { return m == 0 || m == 3 || m == 4 || m == 5 || m == 6 || m == 7; }
bool mode_needs_left(int m) { return m == 1 || m == 4 || m == 5 || m == 6 || m == 8; }
bool mode_needs_tl(int m) { return m == 4 || m == 5 || m == 6; }

}  // namespace

std::string format_mb(const MbRecord& m) {
  static const char* kinds[] = {"I4x4", "I8x8", "I16x16", "IPCM", "P", "B", "PSkip", "BSkip", "CONCEAL"};
  char b[512];
  int n = snprintf(b, sizeof b, "mb %d (%d,%d) slice %d %s%s%s type %d t8 %d i16 %d cm %d cbp %d dqp %d qp %d qpc %d,%d modes ",
                   m.addr, m.mb_x, m.mb_y, m.slice_num, kinds[m.kind < 9 ? m.kind : 8], m.first_in_slice ? " first" : "",
                   m.last_in_slice ? " last" : "", m.mb_type, m.transform_8x8, m.i16_mode, m.chroma_mode, m.cbp,
                   m.mb_qp_delta, m.qp_y, m.qp_c[0], m.qp_c[1]);
  for (int i = 0; i < 16; ++i) n += snprintf(b + n, sizeof b - n, "%d", m.intra_modes[i]);
  n += snprintf(b + n, sizeof b - n, " tc ");
  for (int i = 0; i < 16; ++i) n += snprintf(b + n, sizeof b - n, "%d%s", m.total_luma[i], i < 15 ? "," : "");
  n += snprintf(b + n, sizeof b - n, " dc %d cdc %d,%d cac ", m.total_luma_dc, m.total_cdc[0], m.total_cdc[1]);
  for (int c = 0; c < 2; ++c)
    for (int i = 0; i < 4; ++i) n += snprintf(b + n, sizeof b - n, "%d%s", m.total_cac[c][i], c * 4 + i < 7 ? "," : "");
  snprintf(b + n, sizeof b - n, " nz %04x/%d/%x/%x/%x", m.luma_nz, m.luma_dc_nz, m.chroma_dc_nz, m.cb_ac_nz, m.cr_ac_nz);
  std::string line = b;
  if (m.field) line += " field";
  if (m.kind >= MB_P && m.kind <= MB_B_SKIP) line += format_motion(m);
  return line;
}

void Frame::alloc(int w, int h, int cw, int ch) {
  width = w;
  height = h;
  cwidth = cw;
  cheight = ch;
  y.assign((size_t)w * h, 0);
  cb.assign((size_t)cw * ch, 128);
  cr.assign((size_t)cw * ch, 128);
}

H264Model::H264Model() {}

// macroblock address of a neighbouring location or -1, clause 6.4.12.1
int H264Model::mb_neighbour(const MbRecord& cur, int xN, int yN, int maxW, int maxH, int& xW, int& yW,
                            bool for_conceal) const {
  if (mbaff_) {
    int addr = mbaff_locate(cur, xN, yN, maxW, maxH, xW, yW);
    if (addr < 0 || addr == cur.addr || addr == (cur.addr ^ 1)) return addr;
    return mbaff_pair_available(addr & ~1, cur, for_conceal) ? addr : -1;
  }
  int mx = cur.mb_x, my = cur.mb_y;
  int addr = -1;
  if (xN < 0 && yN < 0) {
    if (mx > 0 && my > 0) addr = cur.addr - W_ - 1;
  } else if (xN < 0 && yN < maxH) {
    if (mx > 0) addr = cur.addr - 1;
  } else if (xN < 0) {
    addr = -1;
  } else if (xN < maxW && yN < 0) {
    if (my > 0) addr = cur.addr - W_;
  } else if (xN < maxW && yN < maxH) {
    addr = cur.addr;
  } else if (xN < maxW) {
    addr = -1;
  } else if (yN < 0) {
    if (my > 0 && mx < W_ - 1) addr = cur.addr - W_ + 1;
  }
  xW = (xN + maxW) % maxW;
  yW = (yN + maxH) % maxH;
  if (addr < 0) return -1;
  if (addr == cur.addr) return addr;
  const MbRecord& n = mbs_[addr];
  if (!n.decoded) return -1;
  if (!for_conceal && (n.concealed || n.slice_num != cur.slice_num)) return -1;
  if (for_conceal && !options.conceal_any_slice && n.slice_num != cur.slice_num) return -1;
  return addr;
}

bool H264Model::mb_available_for_intra(int addr, const MbRecord& cur) const {
  if (addr < 0) return false;
  if (addr == cur.addr) return true;
  const MbRecord& n = mbs_[addr];
  if (job_->constrained_intra_pred && !n.intra()) return false;
  return true;
}

PictureResult H264Model::decode_picture(const PictureJob& job, const MemReader& mem) {
  PictureResult res;
  job_ = &job;
  mbaff_ = job.mbaff();
  W_ = job.width_mbs;
  int pic_mbs = job.pic_mbs;
  H_ = W_ ? pic_mbs / W_ : 0;
  res.mbs = pic_mbs;
  unf_.alloc(W_ * 16, H_ * 16, W_ * 8, H_ * 8);
  mbs_.assign(pic_mbs, MbRecord());
  for (int a = 0; a < pic_mbs; ++a) {
    mbs_[a].addr = a;
    mbs_[a].mb_x = mbaff_ ? (a / 2) % W_ : a % W_;
    mbs_[a].mb_y = mbaff_ ? 2 * ((a / 2) / W_) + a % 2 : a / W_;
  }
  for (bool& v : field_view_valid_) v = false;
  fence_ = false;

  // LevelScale, clause 8.5.9
  for (int l = 0; l < 6; ++l)
    for (int m = 0; m < 6; ++m)
      for (int k = 0; k < 16; ++k) ls4_[l][m][k] = job.scaling4x4[l][k] * norm_adjust4x4(m, k / 4, k % 4);
  for (int l = 0; l < 2; ++l)
    for (int m = 0; m < 6; ++m)
      for (int k = 0; k < 64; ++k) ls8_[l][m][k] = job.scaling8x8[l][k] * norm_adjust8x8(m, k / 8, k % 8);

  int next = 0;         // next macroblock to produce
  int last_slice = -1;  // last slice that produced records
  const int n_slices = (int)job.slices.size();
  for (int k = 0; k < n_slices; ++k) {
    const JobSlice& s = job.slices[k];
    if (s.entry_error || s.first_mb < next || s.first_mb >= pic_mbs) {
      ++res.skipped_slices;
      char b[128];
      snprintf(b, sizeof b, "slice %d skipped (first_mb %d, current %d)", k, s.first_mb, next);
      res.errors.push_back(b);
      continue;
    }
    // gap before the slice
    if (s.first_mb > next) {
      const JobSlice* gs = last_slice >= 0 ? &job.slices[last_slice] : &s;
      for (int a = next; a < s.first_mb; ++a) {
        conceal_mb(mbs_[a], gs->slice_num, gs);
        ++res.concealed;
      }
      if (next > 0) mbs_[s.first_mb - 1].last_in_slice = true;
    }
    int end = next;
    bool ok = decode_slice(s, s.first_mb, pic_mbs, mem, end, res);
    last_slice = k;
    next = end;
    if (!ok) {
      // The rest of the slice is discarded, and the gap up to the next valid
      // entry or the picture end is concealed with this slice's controls.
      res.parse_error = true;
      if (s.slice_type != SLICE_I && !options.inter_slices) res.unsupported = true;
    }
    if (next > s.first_mb) mbs_[next - 1].last_in_slice = true;
  }
  if (next < pic_mbs) {
    res.parse_error = true;  // picture ended early
    const JobSlice* gs = last_slice >= 0 ? &job.slices[last_slice] : (n_slices ? &job.slices[0] : nullptr);
    for (int a = next; a < pic_mbs; ++a) {
      conceal_mb(mbs_[a], gs ? gs->slice_num : 0, gs);
      ++res.concealed;
    }
    if (pic_mbs > 0) mbs_[pic_mbs - 1].last_in_slice = true;
  }
  if (pic_mbs > 0) mbs_[pic_mbs - 1].last_in_pic = true;
  if (res.skipped_slices) res.parse_error = true;
  res.fence = fence_;
  if (on_mb)
    for (auto& m : mbs_) on_mb(m);

  pic_ = unf_;
  deblock_picture();
  store_to_dpb();
  return res;
}

bool H264Model::decode_slice(const JobSlice& s, int first, int limit, const MemReader& mem, int& next,
                             PictureResult& res) {
  // emulation prevention state from the two bytes before the data
  int zeros = 0;
  // no byte exists below address 0, so data at address 0 or 1 follows fewer zeros
  if (options.epb_state_from_memory) {
    if (s.data_addr >= 1 && mem.read8(s.data_addr - 1) == 0) {
      zeros = 1;
      if (s.data_addr >= 2 && mem.read8(s.data_addr - 2) == 0) zeros = 2;
    }
  }
  BitReader br(&mem, s.data_addr, s.end_addr, s.data_bit, zeros);
  int qp_pred = s.slice_qp;
  int addr = first;
  auto fail = [&](const std::string& e) {
    char b[256];
    snprintf(b, sizeof b, "slice %d mb %d: %s", s.slice_num, addr, e.c_str());
    res.errors.push_back(b);
    next = addr;
    return false;
  };
  if (job_->cabac) return decode_slice_cabac(br, s, first, limit, next, res);
  if (s.slice_type != SLICE_I) {
    if (!options.inter_slices) return fail("P/B slices not supported yet");
    std::string err;
    if (!decode_inter_slice(br, s, first, limit, addr, err)) return fail(err);
    next = addr;
    return true;
  }

  for (;;) {
    MbRecord& mb = mbs_[addr];
    int a = mb.addr, x = mb.mb_x, y = mb.mb_y;
    mb = MbRecord();
    mb.addr = a;
    mb.mb_x = x;
    mb.mb_y = y;
    mb.slice_num = s.slice_num;
    mb.first_in_slice = (addr == first);
    mb.deblock_idc = s.deblock_idc;
    mb.alpha_offset_div2 = s.alpha_offset_div2;
    mb.beta_offset_div2 = s.beta_offset_div2;
    if (mbaff_) mb.field = addr % 2 == 0 ? br.u1() != 0 : mbs_[addr - 1].field;
    std::string err;
    bool ok = decode_mb_cavlc(br, s, mb, qp_pred, err);
    if (ok && br.overrun()) {
      ok = false;
      err = "read past the end of the NAL unit";
    }
    if (!ok) {
      mb = MbRecord();
      mb.addr = a;
      mb.mb_x = x;
      mb.mb_y = y;
      return fail(err);
    }

    if (mb.pcm())
      reconstruct_pcm(mb);
    else
      reconstruct_intra(mb);
    mb.decoded = true;
    ++addr;
    if (addr >= limit) break;
    if (!br.more_rbsp_data()) break;
  }
  next = addr;
  return true;
}

bool H264Model::decode_mb_cavlc(BitReader& br, const JobSlice& s, MbRecord& mb, int& qp_pred, std::string& err) {
  int lz = options.max_ue_leading_zeros;
  uint32_t mb_type = br.ue(lz);
  if (br.error()) {
    err = "mb_type: bad Exp-Golomb code";
    return false;
  }
  mb.mb_type = (int)mb_type;
  if (mb_type > 25) {
    err = "mb_type out of range";
    return false;
  }
  return parse_intra_mb(br, s, mb, (int)mb_type, qp_pred, err);
}

int H264Model::nc_luma(const MbRecord& mb, int blk) const {
  int x = kBlkX[blk], y = kBlkY[blk];
  int xW, yW;
  int nA = 0, nB = 0;
  int a = mb_neighbour(mb, x - 1, y, 16, 16, xW, yW);
  bool availA = a >= 0;
  if (availA) nA = (a == mb.addr ? mb : mbs_[a]).total_luma[blk_index(xW, yW)];
  int b = mb_neighbour(mb, x, y - 1, 16, 16, xW, yW);
  bool availB = b >= 0;
  if (availB) nB = (b == mb.addr ? mb : mbs_[b]).total_luma[blk_index(xW, yW)];
  if (availA && availB) return (nA + nB + 1) >> 1;
  if (availA) return nA;
  if (availB) return nB;
  return 0;
}

int H264Model::nc_chroma(const MbRecord& mb, int comp, int blk) const {
  int x = (blk % 2) * 4, y = (blk / 2) * 4;
  int xW, yW;
  int nA = 0, nB = 0;
  int a = mb_neighbour(mb, x - 1, y, 8, 8, xW, yW);
  bool availA = a >= 0;
  if (availA) nA = (a == mb.addr ? mb : mbs_[a]).total_cac[comp][2 * (yW / 4) + xW / 4];
  int b = mb_neighbour(mb, x, y - 1, 8, 8, xW, yW);
  bool availB = b >= 0;
  if (availB) nB = (b == mb.addr ? mb : mbs_[b]).total_cac[comp][2 * (yW / 4) + xW / 4];
  if (availA && availB) return (nA + nB + 1) >> 1;
  if (availA) return nA;
  if (availB) return nB;
  return 0;
}

// residual_block_cavlc, clause 7.3.5.3.2
bool H264Model::read_residual_block(BitReader& br, int nC, int start, int end, int max_coeff, int* levels, int& total,
                                    std::string& err) {
  for (int i = 0; i < max_coeff; ++i) levels[i] = 0;
  int t1, tc;
  if (!read_coeff_token(br, nC, t1, tc)) {
    err = "coeff_token: invalid code";
    return false;
  }
  total = tc;
  if (tc > end - start + 1) {
    err = "coeff_token: TotalCoeff out of range";
    return false;
  }
  if (tc == 0) return true;
  int level_val[16], run_val[16];
  int suffix_length = (tc > 10 && t1 < 3) ? 1 : 0;
  for (int i = 0; i < tc; ++i) {
    if (i < t1) {
      level_val[i] = br.u1() ? -1 : 1;
      continue;
    }

    // Stop counting at a level_prefix of 20, because from there on every
    // levelCode gives a level outside [-32768, 32767].
    int level_prefix = 0;
    while (br.u1() == 0) {
      ++level_prefix;
      if (br.overrun()) {
        err = "read past the end of the NAL unit";
        return false;
      }
      if (level_prefix >= 20) {
        err = "coefficient level out of range";
        return false;
      }
    }
    int level_code = (std::min(15, level_prefix) << suffix_length);
    int suffix_size = suffix_length;
    if (level_prefix == 14 && suffix_length == 0) suffix_size = 4;
    if (level_prefix >= 15) suffix_size = level_prefix - 3;
    if (suffix_size > 0) level_code += (int)br.u(suffix_size);
    if (level_prefix >= 15 && suffix_length == 0) level_code += 15;
    if (level_prefix >= 16) level_code += (1 << (level_prefix - 3)) - 4096;
    if (i == t1 && t1 < 3) level_code += 2;
    int v = (level_code % 2 == 0) ? (level_code + 2) >> 1 : (-level_code - 1) >> 1;
    if (v > 32767 || v < -32768) {
      err = "coefficient level out of range";
      return false;
    }
    level_val[i] = v;
    if (suffix_length == 0) suffix_length = 1;
    if (std::abs(v) > (3 << (suffix_length - 1)) && suffix_length < 6) ++suffix_length;
  }
  int zeros_left = 0;
  if (tc < end - start + 1) {
    int tz;
    if (!read_total_zeros(br, max_coeff, tc, tz)) {
      err = "total_zeros: invalid code";
      return false;
    }
    if (tz > end - start + 1 - tc) {
      err = "total_zeros out of range";
      return false;
    }
    zeros_left = tz;
  }
  for (int i = 0; i < tc - 1; ++i) {
    if (zeros_left > 0) {
      int rb;
      if (!read_run_before(br, zeros_left, rb)) {
        err = "run_before: invalid code";
        return false;
      }
      if (rb > zeros_left) {
        err = "run_before out of range";
        return false;
      }
      run_val[i] = rb;
    } else {
      run_val[i] = 0;
    }
    zeros_left -= run_val[i];
  }
  run_val[tc - 1] = zeros_left;
  int coeff_num = -1;
  for (int i = tc - 1; i >= 0; --i) {
    coeff_num += run_val[i] + 1;
    levels[start + coeff_num] = level_val[i];
  }
  return true;
}

bool H264Model::parse_intra_mb(BitReader& br, const JobSlice& s, MbRecord& mb, int mb_type, int& qp_pred,
                               std::string& err) {
  const PictureJob& job = *job_;
  int lz = options.max_ue_leading_zeros;
  int xW, yW;

  if (mb_type == 25) {
    // I_PCM
    mb.kind = MB_IPCM;
    while (!br.byte_aligned()) {
      if (br.u1() != 0) {
        err = "pcm_alignment_zero_bit is not zero";
        return false;
      }
    }
    for (int i = 0; i < 256; ++i) {
      int x = i % 16, y = i / 16;
      int b = blk_index(x, y);
      mb.coef[b][(y % 4) * 4 + (x % 4)] = (int16_t)br.u(8);
    }
    if (job.chroma != 0) {
      for (int c = 0; c < 2; ++c)
        for (int i = 0; i < 64; ++i) {
          int x = i % 8, y = i / 8;
          int b = 2 * (y / 4) + x / 4;
          mb.coef[BLK_CB_AC + 4 * c + b][(y % 4) * 4 + (x % 4)] = (int16_t)br.u(8);
        }
    }
    mb.coef_sent = 0xffffu | (job.chroma != 0 ? (0xffu << BLK_CB_AC) : 0u);
    mb.qp_y = qp_pred;
    for (int c = 0; c < 2; ++c) {
      int off = c ? job.cr_qp_offset : job.cb_qp_offset;
      mb.qp_c[c] = kChromaQp[clip3(0, 51, mb.qp_y + off)];
    }
    for (int b = 0; b < 16; ++b) mb.total_luma[b] = 16;
    for (int c = 0; c < 2; ++c)
      for (int b = 0; b < 4; ++b) mb.total_cac[c][b] = 16;
    mb.total_luma_dc = 16;
    mb.total_cdc[0] = mb.total_cdc[1] = 16;
    mb.cbp = 0x2f;
    for (int b = 0; b < 16; ++b) mb.intra_modes[b] = 2;
    return true;
  }

  bool i16 = mb_type >= 1 && mb_type <= 24;
  int cbp_luma = 0, cbp_chroma = 0;
  if (i16) {
    mb.kind = MB_I16X16;
    mb.i16_mode = (mb_type - 1) % 4;
    cbp_chroma = ((mb_type - 1) / 4) % 3;
    cbp_luma = mb_type >= 13 ? 15 : 0;
    for (int b = 0; b < 16; ++b) mb.intra_modes[b] = 2;
  } else {
    // I_NxN
    mb.transform_8x8 = job.transform_8x8_mode ? br.u1() != 0 : false;
    mb.kind = mb.transform_8x8 ? MB_I8X8 : MB_I4X4;
    int nblk = mb.transform_8x8 ? 4 : 16;
    int prev_flag[16], rem[16];
    for (int i = 0; i < nblk; ++i) {
      prev_flag[i] = br.u1();
      rem[i] = prev_flag[i] ? 0 : (int)br.u(3);
    }

    // prediction modes, clauses 8.3.1.1 and 8.3.2.1
    for (int i = 0; i < nblk; ++i) {
      int x = mb.transform_8x8 ? (i % 2) * 8 : kBlkX[i];
      int y = mb.transform_8x8 ? (i / 2) * 8 : kBlkY[i];
      int xa, ya, xb, yb;
      int a = mb_neighbour(mb, x - 1, y, 16, 16, xa, ya);
      int b = mb_neighbour(mb, x, y - 1, 16, 16, xb, yb);
      bool dc_pred = a < 0 || b < 0 || !mb_available_for_intra(a, mb) || !mb_available_for_intra(b, mb);
      int modeN[2];
      for (int n = 0; n < 2; ++n) {
        int addrN = n == 0 ? a : b;
        int xN = n == 0 ? xa : xb, yN = n == 0 ? ya : yb;
        if (dc_pred) {
          modeN[n] = 2;
          continue;
        }
        const MbRecord& m = addrN == mb.addr ? mb : mbs_[addrN];
        if (m.kind == MB_I4X4) {
          if (!mb.transform_8x8)
            modeN[n] = m.intra_modes[blk_index(xN, yN)];
          else {
            int b8 = 2 * (yN / 8) + xN / 8;
            // block 2 of a frame macroblock beside a field pair takes block 3 of the left 8x8 block
            bool mixed = mbaff_ && n == 0 && i == 2 && !mb.field && m.field;
            modeN[n] = m.intra_modes[b8 * 4 + (n == 0 ? (mixed ? 3 : 1) : 2)];
          }
        } else if (m.kind == MB_I8X8) {
          int b8 = 2 * (yN / 8) + xN / 8;
          modeN[n] = m.intra_modes[b8 * 4];
        } else {
          modeN[n] = 2;
        }
      }
      int pred = std::min(modeN[0], modeN[1]);
      int mode = prev_flag[i] ? pred : (rem[i] < pred ? rem[i] : rem[i] + 1);
      if (mb.transform_8x8)
        for (int k = 0; k < 4; ++k) mb.intra_modes[i * 4 + k] = mode;
      else
        mb.intra_modes[i] = mode;
    }
  }

  if (job.chroma == 1 || job.chroma == 2) {
    uint32_t m = br.ue(lz);
    if (br.error() || m > 3) {
      err = "intra_chroma_pred_mode out of range";
      return false;
    }
    mb.chroma_mode = (int)m;
  }
  if (!i16) {
    uint32_t code = br.ue(lz);
    uint32_t maxc = (job.chroma == 1 || job.chroma == 2) ? 47 : 15;
    if (br.error() || code > maxc) {
      err = "coded_block_pattern out of range";
      return false;
    }
    int cbp = maxc == 47 ? kCbpIntra420[code] : kCbpIntraMono[code];
    cbp_luma = cbp % 16;
    cbp_chroma = cbp / 16;
  }
  mb.cbp = cbp_luma + 16 * cbp_chroma;

  // a mode that needs unavailable samples is a syntax error
  {
    auto avail = [&](int xN, int yN) {
      int a = mb_neighbour(mb, xN, yN, 16, 16, xW, yW);
      return a >= 0 && mb_available_for_intra(a, mb);
    };
    if (i16) {
      bool t = avail(0, -1), l = avail(-1, 0), tl = avail(-1, -1);
      int m = mb.i16_mode;
      if ((m == 0 && !t) || (m == 1 && !l) || (m == 3 && !(t && l && tl))) {
        err = "Intra16x16PredMode needs unavailable samples";
        return false;
      }
    } else {
      int n = mb.transform_8x8 ? 4 : 16;
      for (int i = 0; i < n; ++i) {
        int x = mb.transform_8x8 ? (i % 2) * 8 : kBlkX[i];
        int y = mb.transform_8x8 ? (i / 2) * 8 : kBlkY[i];
        int m = mb.intra_modes[mb.transform_8x8 ? i * 4 : i];
        bool t = avail(x, y - 1), l = avail(x - 1, y), tl = avail(x - 1, y - 1);
        if ((mode_needs_top(m) && !t) || (mode_needs_left(m) && !l) || (mode_needs_tl(m) && !tl)) {
          err = "Intra NxN prediction mode needs unavailable samples";
          return false;
        }
      }
    }
    if (job.chroma != 0) {
      bool t = avail(0, -1), l = avail(-1, 0), tl = avail(-1, -1);
      int m = mb.chroma_mode;
      if ((m == 1 && !l) || (m == 2 && !t) || (m == 3 && !(t && l && tl))) {
        err = "intra_chroma_pred_mode needs unavailable samples";
        return false;
      }
    }
  }

  mb.qp_y = qp_pred;
  if (cbp_luma > 0 || cbp_chroma > 0 || i16) {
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

  return parse_residual_cavlc(br, mb, i16, cbp_luma, cbp_chroma, err);
}

// residual_luma(0, 15) and chroma of residual() with CAVLC
bool H264Model::parse_residual_cavlc(BitReader& br, MbRecord& mb, bool i16, int cbp_luma, int cbp_chroma,
                                     std::string& err) {
  const PictureJob& job = *job_;
  bool field_scan = job.field() || mb.field;
  const uint8_t* scan4 = field_scan ? kField4x4 : kZigzag4x4;
  const uint8_t* scan8 = field_scan ? kField8x8 : kZigzag8x8;
  int lv[64];
  int tc;
  if (i16) {
    int nC = nc_luma(mb, 0);
    if (!read_residual_block(br, nC, 0, 15, 16, lv, tc, err)) return false;
    mb.total_luma_dc = (uint8_t)tc;
    for (int k = 0; k < 16; ++k) mb.coef[BLK_LUMA_DC][scan4[k]] = (int16_t)lv[k];
    mb.coef_sent |= 1u << BLK_LUMA_DC;
    mb.luma_dc_nz = tc > 0;
  }
  for (int b8 = 0; b8 < 4; ++b8) {
    if (mb.transform_8x8) {
      int lv8[64] = {};
      bool coded = (cbp_luma >> b8) & 1;
      for (int i4 = 0; i4 < 4; ++i4) {
        int blk = b8 * 4 + i4;
        if (coded) {
          int nC = nc_luma(mb, blk);
          if (!read_residual_block(br, nC, 0, 15, 16, lv, tc, err)) return false;
          mb.total_luma[blk] = (uint8_t)tc;
          for (int i = 0; i < 16; ++i) lv8[4 * i + i4] = lv[i];
        }
      }
      if (coded) {
        int r8[64];
        for (int k = 0; k < 64; ++k) r8[scan8[k]] = lv8[k];
        bool nz = false;
        for (int q = 0; q < 4; ++q)
          for (int k = 0; k < 16; ++k) {
            int yy = (q / 2) * 4 + k / 4, xx = (q % 2) * 4 + k % 4;
            mb.coef[b8 * 4 + q][k] = (int16_t)r8[yy * 8 + xx];
            if (r8[yy * 8 + xx]) nz = true;
          }
        for (int q = 0; q < 4; ++q) mb.coef_sent |= 1u << (b8 * 4 + q);
        if (nz) mb.luma_nz |= (uint16_t)(0xf << (b8 * 4));
      }
    } else {
      for (int i4 = 0; i4 < 4; ++i4) {
        int blk = b8 * 4 + i4;
        if (!((cbp_luma >> b8) & 1)) continue;
        int nC = nc_luma(mb, blk);
        if (i16) {
          if (!read_residual_block(br, nC, 0, 14, 15, lv, tc, err)) return false;
          for (int k = 0; k < 15; ++k) mb.coef[blk][scan4[k + 1]] = (int16_t)lv[k];
        } else {
          if (!read_residual_block(br, nC, 0, 15, 16, lv, tc, err)) return false;
          for (int k = 0; k < 16; ++k) mb.coef[blk][scan4[k]] = (int16_t)lv[k];
        }
        mb.total_luma[blk] = (uint8_t)tc;
        mb.coef_sent |= 1u << blk;
        if (tc > 0) mb.luma_nz |= (uint16_t)(1u << blk);
      }
    }
  }
  if (job.chroma == 1) {
    if (cbp_chroma & 3) {
      for (int c = 0; c < 2; ++c) {
        if (!read_residual_block(br, -1, 0, 3, 4, lv, tc, err)) return false;
        mb.total_cdc[c] = (uint8_t)tc;
        for (int k = 0; k < 4; ++k) mb.coef[BLK_CB_DC + c][k] = (int16_t)lv[k];
        mb.coef_sent |= 1u << (BLK_CB_DC + c);
        if (tc > 0) mb.chroma_dc_nz |= (uint8_t)(1u << c);
      }
    }
    if (cbp_chroma & 2) {
      for (int c = 0; c < 2; ++c)
        for (int b = 0; b < 4; ++b) {
          int nC = nc_chroma(mb, c, b);
          if (!read_residual_block(br, nC, 0, 14, 15, lv, tc, err)) return false;
          mb.total_cac[c][b] = (uint8_t)tc;
          for (int k = 0; k < 15; ++k) mb.coef[BLK_CB_AC + 4 * c + b][scan4[k + 1]] = (int16_t)lv[k];
          mb.coef_sent |= 1u << (BLK_CB_AC + 4 * c + b);
          if (tc > 0) {
            if (c == 0)
              mb.cb_ac_nz |= (uint8_t)(1u << b);
            else
              mb.cr_ac_nz |= (uint8_t)(1u << b);
          }
        }
    }
  } else if (job.chroma == 2) {
    err = "4:2:2 not supported";
    return false;
  }
  return true;
}

void H264Model::reconstruct_pcm(MbRecord& mb) {
  for (int b = 0; b < 16; ++b)
    for (int k = 0; k < 16; ++k) {
      int v = mb.coef[b][k];
      mb.res[b][k] = (int16_t)sat_res(v);
      mb.pix[b][k] = (uint8_t)v;
      Ymb(mb, kBlkX[b] + k % 4, kBlkY[b] + k / 4) = (uint8_t)v;
    }
  mb.res_sent = 0xffff;
  if (job_->chroma != 0) {
    for (int c = 0; c < 2; ++c)
      for (int b = 0; b < 4; ++b)
        for (int k = 0; k < 16; ++k) {
          int v = mb.coef[BLK_CB_AC + 4 * c + b][k];
          mb.res[BLK_CB + 4 * c + b][k] = (int16_t)sat_res(v);
          mb.pix[BLK_CB + 4 * c + b][k] = (uint8_t)v;
          Cmb(mb, c, (b % 2) * 4 + k % 4, (b / 2) * 4 + k / 4) = (uint8_t)v;
        }
    mb.res_sent |= 0xffu << BLK_CB;
  } else {
    for (int b = 16; b < 24; ++b)
      for (int k = 0; k < 16; ++k) mb.pix[b][k] = 128;
  }
}

void H264Model::reconstruct_intra(MbRecord& mb) {
  const PictureJob& job = *job_;
  int xW, yW;
  bool bypass = job.transform_bypass && mb.qp_y == 0;  // QP'Y is QPY at 8 bits
  auto avail = [&](int xN, int yN, int cur_blk, int blk_size) {
    int a = mb_neighbour(mb, xN, yN, 16, 16, xW, yW);
    if (a < 0 || !mb_available_for_intra(a, mb)) return false;
    if (a == mb.addr) {
      // earlier blocks of the same macroblock
      if (blk_size == 4) return blk_index(xW, yW) < cur_blk;
      return (2 * (yW / 8) + xW / 8) < cur_blk;
    }
    return true;
  };
  int qP = mb.qp_y;
  const int intra_list_y = 0;
  int d[64], r[64];

  if (mb.kind == MB_I4X4 || mb.kind == MB_I8X8) {
    int N = mb.kind == MB_I4X4 ? 4 : 8;
    int nblk = N == 4 ? 16 : 4;
    for (int i = 0; i < nblk; ++i) {
      int bx = N == 4 ? kBlkX[i] : (i % 2) * 8, by = N == 4 ? kBlkY[i] : (i / 2) * 8;
      int mode = mb.intra_modes[N == 4 ? i : i * 4];
      bool has_top = avail(bx, by - 1, i, N);
      bool has_left = avail(bx - 1, by, i, N);
      bool has_tl = avail(bx - 1, by - 1, i, N);
      bool has_tr = avail(bx + N, by - 1, i, N);
      int topa[17], lefta[9];
      for (int k = 0; k < 17; ++k) topa[k] = 128;
      for (int k = 0; k < 9; ++k) lefta[k] = 128;
      if (has_tl) topa[0] = lefta[0] = luma_at(mb, bx - 1, by - 1);
      if (has_top) {
        for (int k = 0; k < N; ++k) topa[1 + k] = luma_at(mb, bx + k, by - 1);
        for (int k = N; k < 2 * N; ++k) topa[1 + k] = has_tr ? luma_at(mb, bx + k, by - 1) : topa[N];
      }
      if (has_left)
        for (int k = 0; k < N; ++k) lefta[1 + k] = luma_at(mb, bx - 1, by + k);
      int pred[64];
      if (N == 8) {
        // reference sample filtering, clause 8.3.2.2.1
        int ft[17], fl[9];
        for (int k = 0; k < 17; ++k) ft[k] = topa[k];
        for (int k = 0; k < 9; ++k) fl[k] = lefta[k];
        auto P = [&](int x) { return topa[x + 1]; };
        auto Lp = [&](int y) { return lefta[y + 1]; };
        if (has_top) {
          ft[1] = has_tl ? (P(-1) + 2 * P(0) + P(1) + 2) >> 2 : (3 * P(0) + P(1) + 2) >> 2;
          for (int x = 1; x < 15; ++x) ft[1 + x] = (P(x - 1) + 2 * P(x) + P(x + 1) + 2) >> 2;
          ft[16] = (P(14) + 3 * P(15) + 2) >> 2;
        }
        if (has_tl) {
          int v;
          if (has_top && has_left)
            v = (P(0) + 2 * P(-1) + Lp(0) + 2) >> 2;
          else if (has_top)
            v = (3 * P(-1) + P(0) + 2) >> 2;
          else if (has_left)
            v = (3 * P(-1) + Lp(0) + 2) >> 2;
          else
            v = P(-1);
          ft[0] = fl[0] = v;
        }
        if (has_left) {
          fl[1] = has_tl ? (Lp(-1) + 2 * Lp(0) + Lp(1) + 2) >> 2 : (3 * Lp(0) + Lp(1) + 2) >> 2;
          for (int y = 1; y < 7; ++y) fl[1 + y] = (Lp(y - 1) + 2 * Lp(y) + Lp(y + 1) + 2) >> 2;
          fl[8] = (Lp(6) + 3 * Lp(7) + 2) >> 2;
        }
        pred_nxn(8, mode, ft, fl, has_top, has_left, pred);
      } else {
        pred_nxn(4, mode, topa, lefta, has_top, has_left, pred);
      }

      // residual
      if (N == 4) {
        const int16_t* c = mb.coef[i];
        bool any = false;
        for (int k = 0; k < 16; ++k) any |= c[k] != 0;
        for (int k = 0; k < 16; ++k) r[k] = 0;
        if (any) {
          if (bypass) {
            for (int k = 0; k < 16; ++k) r[k] = c[k];
            if (mode == 0)
              for (int yy = 1; yy < 4; ++yy)
                for (int xx = 0; xx < 4; ++xx) r[yy * 4 + xx] += r[(yy - 1) * 4 + xx];
            if (mode == 1)
              for (int yy = 0; yy < 4; ++yy)
                for (int xx = 1; xx < 4; ++xx) r[yy * 4 + xx] += r[yy * 4 + xx - 1];
          } else {
            const int* ls = ls4_[intra_list_y][qP % 6];
            for (int k = 0; k < 16; ++k) {
              if (qP >= 24)
                d[k] = dq((int64_t)c[k] * ls[k] * (1 << (qP / 6 - 4)));
              else
                d[k] = (c[k] * ls[k] + (1 << (3 - qP / 6))) >> (4 - qP / 6);
            }
            idct4x4(d, r);
          }
        }
        for (int k = 0; k < 16; ++k) {
          int xx = k % 4, yy = k / 4;
          int v = clip1(pred[k] + r[k]);
          Ymb(mb, bx + xx, by + yy) = (uint8_t)v;
          mb.res[i][k] = (int16_t)sat_res(r[k]);
          mb.pix[i][k] = (uint8_t)v;
        }
        if (any) mb.res_sent |= 1u << i;
      } else {
        int c8[64];
        bool any = false;
        for (int q = 0; q < 4; ++q)
          for (int k = 0; k < 16; ++k) {
            int yy = (q / 2) * 4 + k / 4, xx = (q % 2) * 4 + k % 4;
            c8[yy * 8 + xx] = mb.coef[i * 4 + q][k];
            any |= c8[yy * 8 + xx] != 0;
          }
        for (int k = 0; k < 64; ++k) r[k] = 0;
        if (any) {
          if (bypass) {
            for (int k = 0; k < 64; ++k) r[k] = c8[k];
            if (mode == 0)
              for (int yy = 1; yy < 8; ++yy)
                for (int xx = 0; xx < 8; ++xx) r[yy * 8 + xx] += r[(yy - 1) * 8 + xx];
            if (mode == 1)
              for (int yy = 0; yy < 8; ++yy)
                for (int xx = 1; xx < 8; ++xx) r[yy * 8 + xx] += r[yy * 8 + xx - 1];
          } else {
            const int* ls = ls8_[0][qP % 6];
            for (int k = 0; k < 64; ++k) {
              if (qP >= 36)
                d[k] = dq((int64_t)c8[k] * ls[k] * (1 << (qP / 6 - 6)));
              else
                d[k] = (c8[k] * ls[k] + (1 << (5 - qP / 6))) >> (6 - qP / 6);
            }
            idct8x8(d, r);
          }
        }
        for (int k = 0; k < 64; ++k) {
          int xx = k % 8, yy = k / 8;
          int v = clip1(pred[k] + r[k]);
          Ymb(mb, bx + xx, by + yy) = (uint8_t)v;
          int q = 2 * (yy / 4) + xx / 4;
          int kk = (yy % 4) * 4 + xx % 4;
          mb.res[i * 4 + q][kk] = (int16_t)sat_res(r[k]);
          mb.pix[i * 4 + q][kk] = (uint8_t)v;
        }
        if (any) mb.res_sent |= 0xfu << (i * 4);
      }
    }
  } else {
    // Intra_16x16, clause 8.3.3
    bool has_top = avail(0, -1, 0, 16), has_left = avail(-1, 0, 0, 16), has_tl = avail(-1, -1, 0, 16);
    int top[16], left[16], tl = 128;
    for (int k = 0; k < 16; ++k) {
      top[k] = has_top ? luma_at(mb, k, -1) : 128;
      left[k] = has_left ? luma_at(mb, -1, k) : 128;
    }
    if (has_tl) tl = luma_at(mb, -1, -1);
    int pred[256];
    int m = mb.i16_mode;
    if (m == 0) {
      for (int k = 0; k < 256; ++k) pred[k] = top[k % 16];
    } else if (m == 1) {
      for (int k = 0; k < 256; ++k) pred[k] = left[k / 16];
    } else if (m == 2) {
      int s = 0, v;
      if (has_top && has_left) {
        for (int k = 0; k < 16; ++k) s += top[k] + left[k];
        v = (s + 16) >> 5;
      } else if (has_left) {
        for (int k = 0; k < 16; ++k) s += left[k];
        v = (s + 8) >> 4;
      } else if (has_top) {
        for (int k = 0; k < 16; ++k) s += top[k];
        v = (s + 8) >> 4;
      } else {
        v = 128;
      }
      for (int k = 0; k < 256; ++k) pred[k] = v;
    } else {
      int H = 0, V = 0;
      for (int k = 0; k < 8; ++k) {
        H += (k + 1) * (top[8 + k] - (6 - k >= 0 ? top[6 - k] : tl));
        V += (k + 1) * (left[8 + k] - (6 - k >= 0 ? left[6 - k] : tl));
      }
      int a = 16 * (left[15] + top[15]);
      int b = (5 * H + 32) >> 6, c = (5 * V + 32) >> 6;
      for (int y = 0; y < 16; ++y)
        for (int x = 0; x < 16; ++x) pred[y * 16 + x] = clip1((a + b * (x - 7) + c * (y - 7) + 16) >> 5);
    }

    // luma DC, clause 8.5.10
    int dcY[16];
    {
      const int16_t* c = mb.coef[BLK_LUMA_DC];
      if (bypass) {
        for (int k = 0; k < 16; ++k) dcY[k] = c[k];
      } else {
        int f[16], t[16];
        // hadamard rows, then columns
        for (int i = 0; i < 4; ++i) {
          int c0 = c[4 * i], c1 = c[4 * i + 1], c2 = c[4 * i + 2], c3 = c[4 * i + 3];
          t[4 * i + 0] = c0 + c1 + c2 + c3;
          t[4 * i + 1] = c0 + c1 - c2 - c3;
          t[4 * i + 2] = c0 - c1 - c2 + c3;
          t[4 * i + 3] = c0 - c1 + c2 - c3;
        }
        for (int j = 0; j < 4; ++j) {
          int c0 = t[j], c1 = t[4 + j], c2 = t[8 + j], c3 = t[12 + j];
          f[j] = c0 + c1 + c2 + c3;
          f[4 + j] = c0 + c1 - c2 - c3;
          f[8 + j] = c0 - c1 - c2 + c3;
          f[12 + j] = c0 - c1 + c2 - c3;
        }
        int ls = ls4_[intra_list_y][qP % 6][0];
        for (int k = 0; k < 16; ++k) {
          if (qP >= 36)
            dcY[k] = dq((int64_t)f[k] * ls * (1 << (qP / 6 - 6)));
          else
            dcY[k] = dq(((int64_t)f[k] * ls + (1 << (5 - qP / 6))) >> (6 - qP / 6));
        }
      }
    }
    int rr[256];
    for (int b = 0; b < 16; ++b) {
      int bx = kBlkX[b], by = kBlkY[b];
      const int16_t* c = mb.coef[b];
      int cc[16];
      for (int k = 0; k < 16; ++k) cc[k] = c[k];
      cc[0] = dcY[(by / 4) * 4 + bx / 4];
      bool any = false;
      for (int k = 0; k < 16; ++k) any |= cc[k] != 0;
      for (int k = 0; k < 16; ++k) r[k] = 0;
      if (any) {
        if (bypass) {
          for (int k = 0; k < 16; ++k) r[k] = cc[k];
        } else {
          const int* ls = ls4_[intra_list_y][qP % 6];
          d[0] = cc[0];
          for (int k = 1; k < 16; ++k) {
            if (qP >= 24)
              d[k] = dq((int64_t)cc[k] * ls[k] * (1 << (qP / 6 - 4)));
            else
              d[k] = (cc[k] * ls[k] + (1 << (3 - qP / 6))) >> (4 - qP / 6);
          }
          idct4x4(d, r);
        }
      }
      for (int k = 0; k < 16; ++k) rr[(by + k / 4) * 16 + bx + k % 4] = r[k];
      if (any) mb.res_sent |= 1u << b;
    }
    if (bypass && (m == 0 || m == 1)) {
      if (m == 0)
        for (int y = 1; y < 16; ++y)
          for (int x = 0; x < 16; ++x) rr[y * 16 + x] += rr[(y - 1) * 16 + x];
      else
        for (int y = 0; y < 16; ++y)
          for (int x = 1; x < 16; ++x) rr[y * 16 + x] += rr[y * 16 + x - 1];
    }
    for (int y = 0; y < 16; ++y)
      for (int x = 0; x < 16; ++x) {
        int v = clip1(pred[y * 16 + x] + rr[y * 16 + x]);
        Ymb(mb, x, y) = (uint8_t)v;
        int b = blk_index(x, y), k = (y % 4) * 4 + x % 4;
        mb.res[b][k] = (int16_t)sat_res(rr[y * 16 + x]);
        mb.pix[b][k] = (uint8_t)v;
      }
  }

  // chroma, clauses 8.3.4 and 8.5.11
  if (job.chroma == 0) {
    for (int b = 16; b < 24; ++b)
      for (int k = 0; k < 16; ++k) mb.pix[b][k] = 128;
    return;
  }
  auto cavail = [&](int xN, int yN) {
    int a = mb_neighbour(mb, xN, yN, 8, 8, xW, yW);
    return a >= 0 && a != mb.addr && mb_available_for_intra(a, mb);
  };
  bool has_top = cavail(0, -1), has_left = cavail(-1, 0), has_tl = cavail(-1, -1);
  for (int c = 0; c < 2; ++c) {
    int top[8], left[8], tl = 128;
    for (int k = 0; k < 8; ++k) {
      top[k] = has_top ? chroma_at(mb, c, k, -1) : 128;
      left[k] = has_left ? chroma_at(mb, c, -1, k) : 128;
    }
    if (has_tl) tl = chroma_at(mb, c, -1, -1);
    int pred[64];
    int m = mb.chroma_mode;
    if (m == 0) {
      for (int b = 0; b < 4; ++b) {
        int xO = (b % 2) * 4, yO = (b / 2) * 4;
        int st = 0, sl = 0;
        for (int k = 0; k < 4; ++k) {
          st += top[xO + k];
          sl += left[yO + k];
        }
        int v;
        if ((xO == 0 && yO == 0) || (xO > 0 && yO > 0)) {
          if (has_top && has_left)
            v = (st + sl + 4) >> 3;
          else if (has_left)
            v = (sl + 2) >> 2;
          else if (has_top)
            v = (st + 2) >> 2;
          else
            v = 128;
        } else if (xO > 0 && yO == 0) {
          if (has_top)
            v = (st + 2) >> 2;
          else if (has_left)
            v = (sl + 2) >> 2;
          else
            v = 128;
        } else {
          if (has_left)
            v = (sl + 2) >> 2;
          else if (has_top)
            v = (st + 2) >> 2;
          else
            v = 128;
        }
        for (int y = 0; y < 4; ++y)
          for (int x = 0; x < 4; ++x) pred[(yO + y) * 8 + xO + x] = v;
      }
    } else if (m == 1) {
      for (int k = 0; k < 64; ++k) pred[k] = left[k / 8];
    } else if (m == 2) {
      for (int k = 0; k < 64; ++k) pred[k] = top[k % 8];
    } else {
      int H = 0, V = 0;
      for (int k = 0; k < 4; ++k) {
        H += (k + 1) * (top[4 + k] - (2 - k >= 0 ? top[2 - k] : tl));
        V += (k + 1) * (left[4 + k] - (2 - k >= 0 ? left[2 - k] : tl));
      }
      int a = 16 * (left[7] + top[7]);
      int b = (34 * H + 32) >> 6, cc = (34 * V + 32) >> 6;
      for (int y = 0; y < 8; ++y)
        for (int x = 0; x < 8; ++x) pred[y * 8 + x] = clip1((a + b * (x - 3) + cc * (y - 3) + 16) >> 5);
    }
    int qPc = mb.qp_c[c];
    int list = 1 + c;  // Intra Cb or Intra Cr
    int dcC[4];
    {
      const int16_t* dc = mb.coef[BLK_CB_DC + c];
      if (bypass) {
        for (int k = 0; k < 4; ++k) dcC[k] = dc[k];
      } else {
        int f0 = dc[0] + dc[1] + dc[2] + dc[3];
        int f1 = dc[0] - dc[1] + dc[2] - dc[3];
        int f2 = dc[0] + dc[1] - dc[2] - dc[3];
        int f3 = dc[0] - dc[1] - dc[2] + dc[3];
        int f[4] = {f0, f1, f2, f3};
        int ls = ls4_[list][qPc % 6][0];
        for (int k = 0; k < 4; ++k) dcC[k] = dq(((int64_t)f[k] * ls * (1 << (qPc / 6))) >> 5);
      }
    }
    int rr[64];
    for (int b = 0; b < 4; ++b) {
      int xO = (b % 2) * 4, yO = (b / 2) * 4;
      const int16_t* ac = mb.coef[BLK_CB_AC + 4 * c + b];
      int cc[16];
      for (int k = 0; k < 16; ++k) cc[k] = ac[k];
      cc[0] = dcC[b];
      bool any = false;
      for (int k = 0; k < 16; ++k) any |= cc[k] != 0;
      for (int k = 0; k < 16; ++k) r[k] = 0;
      if (any) {
        if (bypass) {
          for (int k = 0; k < 16; ++k) r[k] = cc[k];
        } else {
          const int* ls = ls4_[list][qPc % 6];
          d[0] = cc[0];
          for (int k = 1; k < 16; ++k) {
            if (qPc >= 24)
              d[k] = dq((int64_t)cc[k] * ls[k] * (1 << (qPc / 6 - 4)));
            else
              d[k] = (cc[k] * ls[k] + (1 << (3 - qPc / 6))) >> (4 - qPc / 6);
          }
          idct4x4(d, r);
        }
        mb.res_sent |= 1u << (BLK_CB + 4 * c + b);
      }
      for (int k = 0; k < 16; ++k) rr[(yO + k / 4) * 8 + xO + k % 4] = r[k];
    }
    if (bypass && (m == 1 || m == 2)) {
      if (m == 2)
        for (int y = 1; y < 8; ++y)
          for (int x = 0; x < 8; ++x) rr[y * 8 + x] += rr[(y - 1) * 8 + x];
      else
        for (int y = 0; y < 8; ++y)
          for (int x = 1; x < 8; ++x) rr[y * 8 + x] += rr[y * 8 + x - 1];
    }
    for (int y = 0; y < 8; ++y)
      for (int x = 0; x < 8; ++x) {
        int v = clip1(pred[y * 8 + x] + rr[y * 8 + x]);
        Cmb(mb, c, x, y) = (uint8_t)v;
        int b = 2 * (y / 4) + x / 4, k = (y % 4) * 4 + x % 4;
        mb.res[BLK_CB + 4 * c + b][k] = (int16_t)sat_res(rr[y * 8 + x]);
        mb.pix[BLK_CB + 4 * c + b][k] = (uint8_t)v;
      }
  }
}

// Interface Specification, Errors and concealment
void H264Model::conceal_mb(MbRecord& mb, int slice_num, const JobSlice* s) {
  int a = mb.addr, x = mb.mb_x, y = mb.mb_y;
  mb = MbRecord();
  mb.addr = a;
  mb.mb_x = x;
  mb.mb_y = y;
  mb.slice_num = slice_num;
  mb.kind = MB_CONCEAL;
  mb.concealed = true;
  if (s) {
    mb.deblock_idc = s->deblock_idc;
    mb.alpha_offset_div2 = s->alpha_offset_div2;
    mb.beta_offset_div2 = s->beta_offset_div2;
    mb.qp_y = s->slice_qp;
  }
  for (int c = 0; c < 2; ++c) {
    int off = c ? job_->cr_qp_offset : job_->cb_qp_offset;
    mb.qp_c[c] = kChromaQp[clip3(0, 51, mb.qp_y + off)];
  }
  for (int b = 0; b < 16; ++b) mb.intra_modes[b] = 2;
  int xW, yW;
  int x0 = x * 16, y0 = y * 16;

  // Copy the co-located macroblock of the reference. A DPB frame of another
  // size was never decoded by this model, so DC prediction is used instead.
  if (job_->conceal_ref_valid && dpb_[job_->conceal_ref_dpb].width == job_->width_mbs * 16 &&
      dpb_[job_->conceal_ref_dpb].height == job_->height_mbs * 16) {
    const Frame& rf = dpb_[job_->conceal_ref_dpb];
    int fs = job_->field() ? 2 : 1, fo = job_->bottom() ? 1 : 0;
    for (int yy = 0; yy < 16; ++yy)
      for (int xx = 0; xx < 16; ++xx) {
        uint8_t v = rf.y[((y0 + yy) * fs + fo) * rf.width + x0 + xx];
        Y(x0 + xx, y0 + yy) = v;
        mb.pix[blk_index(xx, yy)][(yy % 4) * 4 + xx % 4] = v;
      }
    for (int c = 0; c < 2; ++c)
      for (int yy = 0; yy < 8; ++yy)
        for (int xx = 0; xx < 8; ++xx) {
          uint8_t v = (c ? rf.cr : rf.cb)[((y * 8 + yy) * fs + fo) * rf.cwidth + x * 8 + xx];
          if (job_->chroma == 0) v = 128;
          C(c, x * 8 + xx, y * 8 + yy) = v;
          mb.pix[BLK_CB + 4 * c + 2 * (yy / 4) + xx / 4][(yy % 4) * 4 + xx % 4] = v;
        }
    mb.decoded = true;
    return;
  }

  // DC prediction, a concealed neighbour counts as decoded
  int ta = mb_neighbour(mb, 0, -1, 16, 16, xW, yW, true);
  int la = mb_neighbour(mb, -1, 0, 16, 16, xW, yW, true);
  bool has_top = ta >= 0 && ta != mb.addr, has_left = la >= 0 && la != mb.addr;
  int s_t = 0, s_l = 0, v;
  for (int k = 0; k < 16; ++k) {
    if (has_top) s_t += Y(x0 + k, y0 - 1);
    if (has_left) s_l += Y(x0 - 1, y0 + k);
  }
  if (has_top && has_left)
    v = (s_t + s_l + 16) >> 5;
  else if (has_left)
    v = (s_l + 8) >> 4;
  else if (has_top)
    v = (s_t + 8) >> 4;
  else
    v = 128;
  for (int yy = 0; yy < 16; ++yy)
    for (int xx = 0; xx < 16; ++xx) {
      Y(x0 + xx, y0 + yy) = (uint8_t)v;
      mb.pix[blk_index(xx, yy)][(yy % 4) * 4 + xx % 4] = (uint8_t)v;
    }
  int cx0 = x * 8, cy0 = y * 8;
  for (int c = 0; c < 2; ++c) {
    for (int b = 0; b < 4; ++b) {
      int xO = (b % 2) * 4, yO = (b / 2) * 4;
      int cv = 128;
      if (job_->chroma != 0) {
        int st = 0, sl = 0;
        for (int k = 0; k < 4; ++k) {
          if (has_top) st += C(c, cx0 + xO + k, cy0 - 1);
          if (has_left) sl += C(c, cx0 - 1, cy0 + yO + k);
        }
        if ((xO == 0 && yO == 0) || (xO > 0 && yO > 0)) {
          cv = has_top && has_left ? (st + sl + 4) >> 3 : has_left ? (sl + 2) >> 2 : has_top ? (st + 2) >> 2 : 128;
        } else if (xO > 0) {
          cv = has_top ? (st + 2) >> 2 : has_left ? (sl + 2) >> 2 : 128;
        } else {
          cv = has_left ? (sl + 2) >> 2 : has_top ? (st + 2) >> 2 : 128;
        }
      }
      for (int k = 0; k < 16; ++k) {
        C(c, cx0 + xO + k % 4, cy0 + yO + k / 4) = (uint8_t)cv;
        mb.pix[BLK_CB + 4 * c + b][k] = (uint8_t)cv;
      }
    }
  }
  mb.decoded = true;
}

void filter_edge_samples(uint8_t* q0p, int step, int bS, int qPav, int fa, int fb, bool chroma) {
  int indexA = clip3(0, 51, qPav + fa), indexB = clip3(0, 51, qPav + fb);
  int alpha = kAlpha[indexA], beta = kBeta[indexB];
  int p0 = q0p[-step], p1 = q0p[-2 * step], q0 = q0p[0], q1 = q0p[step];
  if (!(std::abs(p0 - q0) < alpha && std::abs(p1 - p0) < beta && std::abs(q1 - q0) < beta)) return;
  if (bS < 4) {
    int tc0 = kTc0[indexA][bS - 1];
    if (!chroma) {
      int p2 = q0p[-3 * step], q2 = q0p[2 * step];
      int ap = std::abs(p2 - p0), aq = std::abs(q2 - q0);
      int tc = tc0 + (ap < beta ? 1 : 0) + (aq < beta ? 1 : 0);
      int delta = clip3(-tc, tc, (((q0 - p0) * 4) + (p1 - q1) + 4) >> 3);
      q0p[-step] = (uint8_t)clip1(p0 + delta);
      q0p[0] = (uint8_t)clip1(q0 - delta);
      if (ap < beta) q0p[-2 * step] = (uint8_t)(p1 + clip3(-tc0, tc0, (p2 + ((p0 + q0 + 1) >> 1) - (p1 << 1)) >> 1));
      if (aq < beta) q0p[step] = (uint8_t)(q1 + clip3(-tc0, tc0, (q2 + ((p0 + q0 + 1) >> 1) - (q1 << 1)) >> 1));
    } else {
      int tc = tc0 + 1;
      int delta = clip3(-tc, tc, (((q0 - p0) * 4) + (p1 - q1) + 4) >> 3);
      q0p[-step] = (uint8_t)clip1(p0 + delta);
      q0p[0] = (uint8_t)clip1(q0 - delta);
    }
  } else {
    if (!chroma) {
      int p2 = q0p[-3 * step], q2 = q0p[2 * step], p3 = q0p[-4 * step], q3 = q0p[3 * step];
      int ap = std::abs(p2 - p0), aq = std::abs(q2 - q0);
      bool strong = std::abs(p0 - q0) < ((alpha >> 2) + 2);
      if (ap < beta && strong) {
        q0p[-step] = (uint8_t)((p2 + 2 * p1 + 2 * p0 + 2 * q0 + q1 + 4) >> 3);
        q0p[-2 * step] = (uint8_t)((p2 + p1 + p0 + q0 + 2) >> 2);
        q0p[-3 * step] = (uint8_t)((2 * p3 + 3 * p2 + p1 + p0 + q0 + 4) >> 3);
      } else {
        q0p[-step] = (uint8_t)((2 * p1 + p0 + q1 + 2) >> 2);
      }
      if (aq < beta && strong) {
        q0p[0] = (uint8_t)((p1 + 2 * p0 + 2 * q0 + 2 * q1 + q2 + 4) >> 3);
        q0p[step] = (uint8_t)((p0 + q0 + q1 + q2 + 2) >> 2);
        q0p[2 * step] = (uint8_t)((2 * q3 + 3 * q2 + q1 + q0 + p0 + 4) >> 3);
      } else {
        q0p[0] = (uint8_t)((2 * q1 + q0 + p1 + 2) >> 2);
      }
    } else {
      q0p[-step] = (uint8_t)((2 * p1 + p0 + q1 + 2) >> 2);
      q0p[0] = (uint8_t)((2 * q1 + q0 + p1 + 2) >> 2);
    }
  }
}

// loop filter, clause 8.7
void H264Model::deblock_picture() {
  if (mbaff_) {
    deblock_mbaff();
    return;
  }
  const PictureJob& job = *job_;
  int n = (int)mbs_.size();
  int Wp = pic_.width;
  int CWp = pic_.cwidth;
  auto qpy = [](const MbRecord& m) { return m.pcm() ? 0 : m.qp_y; };
  auto qpc = [&](const MbRecord& m, int c) {
    int off = c ? job.cr_qp_offset : job.cb_qp_offset;
    return (int)kChromaQp[clip3(0, 51, qpy(m) + off)];
  };
  // bS, clause 8.7.2.1
  auto bs_of = [&](const MbRecord& p, const MbRecord& q, bool mb_edge, bool vertical) {
    if (mb_edge && (p.intra() || q.intra())) return (job.field() && !vertical) ? 3 : 4;
    return 3;
  };
  auto edge_bs = [&](const MbRecord& p, const MbRecord& q, int e, bool vertical, int* bs) {
    if (p.intra() || q.intra()) {
      bs[0] = bs[1] = bs[2] = bs[3] = bs_of(p, q, e == 0, vertical);
    } else {
      inter_edge_bs(p, q, e, vertical, bs);
    }
    return bs[0] || bs[1] || bs[2] || bs[3];
  };
  for (int addr = 0; addr < n; ++addr) {
    const MbRecord& q = mbs_[addr];
    if (q.deblock_idc == 1) continue;
    int mx = q.mb_x, my = q.mb_y;
    bool left = mx > 0 && !(q.deblock_idc == 2 && mbs_[addr - 1].slice_num != q.slice_num);
    bool top = my > 0 && !(q.deblock_idc == 2 && mbs_[addr - W_].slice_num != q.slice_num);
    int fa = q.alpha_offset_div2 * 2, fb = q.beta_offset_div2 * 2;
    for (int dir = 0; dir < 2; ++dir) {
      bool vertical = dir == 0;
      // luma
      for (int e = 0; e < 4; ++e) {
        if (e == 0 && !(vertical ? left : top)) continue;
        if (e > 0 && q.transform_8x8 && (e & 1)) continue;
        const MbRecord& p = e == 0 ? mbs_[vertical ? addr - 1 : addr - W_] : q;
        int bS[4];
        if (!edge_bs(p, q, e, vertical, bS)) continue;
        int qPav = (qpy(p) + qpy(q) + 1) >> 1;
        for (int k = 0; k < 16; ++k) {
          if (!bS[k / 4]) continue;
          int x = mx * 16 + (vertical ? e * 4 : k), y = my * 16 + (vertical ? k : e * 4);
          filter_edge_samples(&pic_.y[y * Wp + x], vertical ? 1 : Wp, bS[k / 4], qPav, fa, fb, false);
        }
      }
      // chroma edges 0 and 4
      if (job.chroma == 1) {
        for (int e = 0; e < 2; ++e) {
          if (e == 0 && !(vertical ? left : top)) continue;
          const MbRecord& p = e == 0 ? mbs_[vertical ? addr - 1 : addr - W_] : q;
          int bS[4];
          if (!edge_bs(p, q, 2 * e, vertical, bS)) continue;
          for (int c = 0; c < 2; ++c) {
            int qPav = (qpc(p, c) + qpc(q, c) + 1) >> 1;
            std::vector<uint8_t>& pl = c ? pic_.cr : pic_.cb;
            for (int k = 0; k < 8; ++k) {
              if (!bS[k / 2]) continue;
              int x = mx * 8 + (vertical ? e * 4 : k), y = my * 8 + (vertical ? k : e * 4);
              filter_edge_samples(&pl[y * CWp + x], vertical ? 1 : CWp, bS[k / 2], qPav, fa, fb, true);
            }
          }
        }
      }
    }
  }
}

void H264Model::store_to_dpb() {
  const PictureJob& job = *job_;
  store_motion();
  Frame& f = dpb_[job.target_dpb];
  int fw = job.width_mbs * 16, fh = job.height_mbs * 16;
  if (f.width != fw || f.height != fh) f.alloc(fw, fh, fw / 2, fh / 2);
  if (!job.field()) {
    f.y = pic_.y;
    f.cb = pic_.cb;
    f.cr = pic_.cr;
    return;
  }
  int par = job.bottom() ? 1 : 0;
  for (int y = 0; y < pic_.height; ++y)
    memcpy(&f.y[(2 * y + par) * fw], &pic_.y[y * fw], fw);
  for (int y = 0; y < pic_.cheight; ++y) {
    memcpy(&f.cb[(2 * y + par) * (fw / 2)], &pic_.cb[y * (fw / 2)], fw / 2);
    memcpy(&f.cr[(2 * y + par) * (fw / 2)], &pic_.cr[y * (fw / 2)], fw / 2);
  }
}

}  // namespace hv
