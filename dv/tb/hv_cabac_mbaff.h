#pragma once
// Included at the end of hv_fieldgen.cpp, after the writers whose bit writer,
// NAL framing, MBAFF neighbour location and CABAC bins it uses.

namespace {

struct CabacMbaffOptions {
  uint64_t seed = 1;
  int width = 48;
  int height = 64;
  int frames = 1;
  std::string layout;
  bool p_layout_given = false;
  std::string p_layout;
  std::vector<int> slice_starts;
  int slice_pct = 0;
  int field_pct = 50;
  int pcm_pct = 15;
  int i16_pct = 40;
  int coded_pct = 50;
  int qp_min = 20;
  int qp_max = 36;
  bool deltas_given = false;
  std::map<int, int> deltas;  // address -1 is the last macroblock
  bool lead_plain = false;
  int lead_delta = 0;
  bool p_frames = false;
  int refs = 2;
  int skip_pct = 20;
  int intra_pct = 10;
  int mvd_max = 12;
  bool b_fields = false;
  bool bottom_first = false;
  bool reorder = false;
  std::string direct = "random";
};

// planned and coded state of one macroblock, as its neighbours read it
struct CabacMbaffMb {
  int slice = 0;
  bool field = false;
  Kind kind = K_I4X4;
  bool luma_ac = false;
  int modes[16] = {};
  int chroma_mode = 0;
  int cbp = 0;
  int qp_delta = 0;
  int planned_delta = 0;
  bool flag_luma_dc = false;
  bool flag_luma[16] = {};
  bool flag_chroma_dc[2] = {};
  bool flag_chroma[2][4] = {};
  bool skip = false;
  bool direct16 = false;
  // prediction of a B macroblock, 0 direct, then bit 0 list 0 and bit 1 list 1 of a 16x16 partition
  int b_pred = 0;
  int b_ref[2] = {};
  int b_mvd[2][2] = {};
  int ref_idx[4] = {};
  int mvd[16][2] = {};
};

// CABAC I and P pictures, MBAFF frames with an optional plain frame picture
// ahead, or with B field pairs between the P frames
class CabacMbaffWriter {
 public:
  explicit CabacMbaffWriter(const CabacMbaffOptions& o)
      : opt_(o), rng_(o.seed), width_mbs_(o.width / 16), height_mbs_(o.height / 16) {}
  std::vector<uint8_t> run();
  std::string error;

 private:
  int rnd(int lo, int hi) { return lo + static_cast<int>(rng_() % static_cast<uint64_t>(hi - lo + 1)); }
  bool chance(int pct) { return rnd(0, 99) < pct; }

  std::vector<uint8_t> sps(int id, bool mbaff);
  std::vector<uint8_t> pps(int id);
  bool plan(bool plain_lead);
  bool plan_slices();
  void picture(std::vector<uint8_t>& out, int nal_header, int pps_id, bool idr, int idr_id, int frame_num, int poc);
  std::vector<uint8_t> b_field(int parity, int frame_num, int poc, int num_ref0, int num_ref1);
  void write_b_mb(int cur, int& qp);
  std::vector<uint8_t> run_b_fields();
  void write_field_flag(int top, bool field);
  bool inferred_field(int top) const;
  bool same_slice(int addr, int cur) const { return mbs_[addr].slice == mbs_[cur].slice; }
  void write_mb(int cur, int& qp);
  void write_inter_mb(int cur, int& qp);
  void write_coded_part(int cur, int& qp, int cbp_chroma);
  int ref_idx_inc(int cur, int x, int y) const;
  int mvd_sum(int cur, int x, int y, int comp) const;
  void write_pcm(int cur);
  void write_residual(int cur, int cat, int comp, int blk, int max_coeff);
  bool block_cond(int cur, int cat, int comp, int blk, int n) const;
  std::vector<int> random_levels(int count);

  int locate(int cur, int xN, int yN, int max_w, int max_h, int& xW, int& yW) const;
  int neighbour(int cur, int xN, int yN) const {
    int xW, yW;
    return locate(cur, xN, yN, 16, 16, xW, yW);
  }

  CabacMbaffOptions opt_;
  std::mt19937_64 rng_;
  int width_mbs_, height_mbs_;
  bool mbaff_ = true;
  bool p_slice_ = false;
  bool b_slice_ = false;
  int num_ref_ = 0;
  int num_ref_b_[2] = {};
  int pic_init_qp_ = 26;
  std::vector<CabacMbaffMb> mbs_;
  hv::CabacEncoder enc_;
  hv::CabacCtx ctx_[hv::CABAC_NUM_CTX];
};

const int kCtxFieldFlag = 70;

// clause 6.4.12.2 in MBAFF frames, clause 6.4.12.1 otherwise, and a
// macroblock of another slice is not available
int CabacMbaffWriter::locate(int cur, int xN, int yN, int max_w, int max_h, int& xW, int& yW) const {
  int addr = -1;
  if (mbaff_) {
    addr = mbaff_neighbour(width_mbs_, cur, xN, yN, max_w, max_h, xW, yW,
                           [this](int m) { return mbs_[m].field; });
  } else {
    int x = cur % width_mbs_, y = cur / width_mbs_;
    if (yN >= max_h || (xN >= max_w && yN >= 0)) return -1;
    int dx = xN < 0 ? -1 : xN >= max_w ? 1 : 0, dy = yN < 0 ? -1 : 0;
    xW = xN - dx * max_w;
    yW = yN - dy * max_h;
    if (x + dx < 0 || x + dx >= width_mbs_ || y + dy < 0) return -1;
    addr = cur + dy * width_mbs_ + dx;
  }
  return addr >= 0 && same_slice(addr, cur) ? addr : -1;
}

std::vector<uint8_t> CabacMbaffWriter::sps(int id, bool mbaff) {
  BitWriter bw;
  bw.u(8, 77);
  bw.u(8, 0);
  bw.u(8, 40);
  bw.ue(static_cast<uint32_t>(id));
  bw.ue(0);  // log2_max_frame_num_minus4
  bw.ue(0);  // pic_order_cnt_type
  bw.ue(4);
  bw.ue(static_cast<uint32_t>(opt_.p_frames ? opt_.refs : 1));
  bw.u(1, 0);
  bw.ue(static_cast<uint32_t>(width_mbs_ - 1));
  bw.ue(static_cast<uint32_t>(height_mbs_ / 2 - 1));
  bw.u(1, 0);  // frame_mbs_only_flag
  bw.u(1, mbaff);
  bw.u(1, 1);
  bw.u(1, 0);
  bw.u(1, 0);
  bw.trailing();
  return bw.bytes();
}

std::vector<uint8_t> CabacMbaffWriter::pps(int id) {
  BitWriter bw;
  bw.ue(static_cast<uint32_t>(id));
  bw.ue(static_cast<uint32_t>(id));
  bw.u(1, 1);  // entropy_coding_mode_flag
  bw.u(1, 1);  // bottom_field_pic_order_in_frame_present_flag
  bw.ue(0);
  bw.ue(0);
  bw.ue(0);
  bw.u(1, 0);
  bw.u(2, 0);
  bw.se(pic_init_qp_ - 26);
  bw.se(0);
  bw.se(rnd(-4, 4));
  bw.u(1, 1);
  bw.u(1, 0);
  bw.u(1, 0);
  bw.trailing();
  return bw.bytes();
}

// Layout tokens name one pair each, cycled over the picture: F (frame), f
// (field) or r (random), then the kinds of the top and bottom macroblock,
// n (I_NxN), d (Intra16x16 without AC), a (Intra16x16 with AC), p (I_PCM),
// r (random) and in P frames m (P macroblock) or s (P_Skip).
bool CabacMbaffWriter::plan(bool plain_lead) {
  int count = width_mbs_ * height_mbs_ / (b_slice_ ? 2 : 1);
  mbs_.assign(count, CabacMbaffMb());
  const std::string& layout = p_slice_ && opt_.p_layout_given ? opt_.p_layout : opt_.layout;
  std::vector<std::string> tokens;
  if (!plain_lead) {
    size_t start = 0;
    while (start <= layout.size() && !layout.empty()) {
      size_t end = layout.find(',', start);
      if (end == std::string::npos) end = layout.size();
      tokens.push_back(layout.substr(start, end - start));
      start = end + 1;
    }
  }
  const char* kinds = p_slice_ ? "ndaprms" : "ndapr";
  for (const std::string& t : tokens)
    if (t.size() != 3 || !strchr("Ffr", t[0]) || !strchr(kinds, t[1]) || !strchr(kinds, t[2])) {
      error = "bad layout token '" + t + "'" + (p_slice_ ? "" : " for an I frame");
      return false;
    }

  for (int cur = 0; cur < count; ++cur) {
    CabacMbaffMb& mb = mbs_[cur];
    char kind = 'r';
    if (plain_lead) {
      kind = 'd';
    } else if (!tokens.empty()) {
      const std::string& t = tokens[(cur / 2) % tokens.size()];
      char structure = t[0];
      if (cur % 2 == 0) mb.field = structure == 'f' || (structure == 'r' && chance(opt_.field_pct));
      kind = t[1 + cur % 2];
    } else if (cur % 2 == 0) {
      mb.field = chance(opt_.field_pct);
    }
    if (b_slice_) {
      mb.field = false;
      mb.skip = chance(opt_.skip_pct);
      if (mb.skip || !chance(opt_.intra_pct)) {
        mb.kind = K_INTER;
        continue;
      }
    } else if (cur % 2) {
      mb.field = mbs_[cur - 1].field;
    }
    if (kind == 'm' || kind == 's') {
      mb.skip = kind == 's';
      mb.kind = K_INTER;
      continue;
    }
    if (kind == 'r' && p_slice_) {
      if (chance(opt_.skip_pct)) mb.skip = true;
      if (mb.skip || !chance(opt_.intra_pct)) {
        mb.kind = K_INTER;
        continue;
      }
    }
    if (kind == 'r') {
      int draw = rnd(0, 99);
      kind = draw < opt_.pcm_pct ? 'p' : draw < opt_.pcm_pct + opt_.i16_pct ? (chance(50) ? 'a' : 'd') : 'n';
    }
    mb.kind = kind == 'p' ? K_PCM : kind == 'n' ? K_I4X4 : K_I16X16;
    mb.luma_ac = kind == 'a';
  }

  // named deltas, every other macroblock 0
  std::map<int, int> deltas = opt_.deltas;
  if (plain_lead) deltas = {{-1, opt_.lead_delta}};
  for (auto& [addr, delta] : deltas) {
    int at = addr < 0 ? count - 1 : addr;
    if (at >= count || (mbaff_ && (mbs_[at].kind == K_PCM || mbs_[at].skip))) {
      error = "--qp-deltas names macroblock " + std::to_string(at) + ", which is missing, skipped or I_PCM";
      return false;
    }
    mbs_[at].planned_delta = delta;
  }
  return !mbaff_ || b_slice_ || plan_slices();
}

// slice numbers of the macroblocks, a new slice at each named pair and at
// random pairs under --slice-pct
bool CabacMbaffWriter::plan_slices() {
  int pairs = static_cast<int>(mbs_.size()) / 2;
  std::vector<bool> starts(pairs, false);
  for (int pair : opt_.slice_starts) {
    if (pair < 1 || pair >= pairs) {
      error = "--slice-starts names pair " + std::to_string(pair) + ", which is not 1 to " + std::to_string(pairs - 1);
      return false;
    }
    starts[pair] = true;
  }
  if (opt_.slice_pct)
    for (int pair = 1; pair < pairs; ++pair)
      if (chance(opt_.slice_pct)) starts[pair] = true;
  int slice = 0;
  for (int cur = 0; cur < 2 * pairs; ++cur) {
    if (cur % 2 == 0 && starts[cur / 2]) ++slice;
    mbs_[cur].slice = slice;
  }
  return true;
}

// Few and small levels keep every transform value inside 16 bits.
std::vector<int> CabacMbaffWriter::random_levels(int count) {
  std::vector<int> levels(count, 0);
  if (!chance(opt_.coded_pct)) return levels;
  int n = rnd(1, std::min(count, 4));
  for (int k = 0; k < n; ++k) {
    int v = chance(70) ? 1 : rnd(2, 3);
    levels[rnd(0, count - 1)] = chance(50) ? v : -v;
  }
  return levels;
}

// condTermFlagN of coded_block_flag, clause 9.3.3.1.1.9, n 0 for A and 1 for B
bool CabacMbaffWriter::block_cond(int cur, int cat, int comp, int blk, int n) const {
  int m = -1, k = 0, xW = 0, yW = 0;
  if (cat == CAT_LUMA_DC || cat == CAT_CHROMA_DC) {
    m = neighbour(cur, -(n == 0), -(n == 1));
  } else if (cat == CAT_CHROMA_AC) {
    m = locate(cur, (blk % 2) * 4 - (n == 0), (blk / 2) * 4 - (n == 1), 8, 8, xW, yW);
    k = 2 * (yW / 4) + xW / 4;
  } else {
    m = locate(cur, kBlkX[blk] - (n == 0), kBlkY[blk] - (n == 1), 16, 16, xW, yW);
    k = blk_at(xW, yW);
  }
  if (m < 0) return mbs_[cur].kind != K_INTER;
  const CabacMbaffMb& s = mbs_[m];
  if (s.kind == K_PCM) return true;
  switch (cat) {
    case CAT_LUMA_DC:
      return s.kind == K_I16X16 && s.flag_luma_dc;
    case CAT_CHROMA_DC:
      return (s.cbp >> 4) != 0 && s.flag_chroma_dc[comp];
    case CAT_CHROMA_AC:
      return (s.cbp >> 4) == 2 && s.flag_chroma[comp][k];
    default:
      return ((s.cbp >> (k / 4)) & 1) && s.flag_luma[k];
  }
}

void CabacMbaffWriter::write_residual(int cur, int cat, int comp, int blk, int max_coeff) {
  CabacMbaffMb& mb = mbs_[cur];
  std::vector<int> levels = random_levels(max_coeff);
  bool coded = false;
  for (int v : levels) coded |= v != 0;
  int inc = block_cond(cur, cat, comp, blk, 0) + 2 * block_cond(cur, cat, comp, blk, 1);
  enc_.decision(ctx_[CTX_CODED_BLOCK + kCodedBlockCatOffset[cat] + inc], coded);
  if (coded) cabac_level_bins(enc_, ctx_, cat, (mb.field && mbaff_) || b_slice_, levels, max_coeff);
  if (cat == CAT_LUMA_DC)
    mb.flag_luma_dc = coded;
  else if (cat == CAT_CHROMA_DC)
    mb.flag_chroma_dc[comp] = coded;
  else if (cat == CAT_CHROMA_AC)
    mb.flag_chroma[comp][blk] = coded;
  else
    mb.flag_luma[blk] = coded;
}

// The terminate bin of mb_type flushes the engine, and the decoder starts
// again after the samples (clause 9.3.1.2).
void CabacMbaffWriter::write_pcm(int cur) {
  CabacMbaffMb& mb = mbs_[cur];
  while (!enc_.byte_aligned()) enc_.put_bits(0, 1);
  for (int i = 0; i < 384; ++i) enc_.put_bits(chance(5) ? 0 : static_cast<uint32_t>(rnd(0, 255)), 8);
  enc_.start();
  mb.cbp = 0x2f;
  mb.flag_luma_dc = true;
  for (bool& f : mb.flag_luma) f = true;
  for (int c = 0; c < 2; ++c) {
    mb.flag_chroma_dc[c] = true;
    for (bool& f : mb.flag_chroma[c]) f = true;
  }
}

void CabacMbaffWriter::write_mb(int cur, int& qp) {
  CabacMbaffMb& mb = mbs_[cur];
  int a = neighbour(cur, -1, 0), b = neighbour(cur, 0, -1), d = neighbour(cur, -1, -1);

  // mb_type
  int mode16 = 2, cbp_chroma = 0;
  if (mb.kind == K_I16X16) {
    std::vector<int> ok = {2};
    if (b >= 0) ok.push_back(0);
    if (a >= 0) ok.push_back(1);
    if (a >= 0 && b >= 0 && d >= 0) ok.push_back(3);
    mode16 = ok[rnd(0, static_cast<int>(ok.size()) - 1)];
  }
  if (mb.kind != K_PCM && opt_.coded_pct > 0) cbp_chroma = rnd(0, 2);
  int type = mb.kind == K_PCM ? 25 : mb.kind == K_I4X4 ? 0 : 1 + mode16 + 4 * cbp_chroma + (mb.luma_ac ? 12 : 0);
  if (p_slice_) {
    enc_.decision(ctx_[CTX_MB_TYPE_P], 1);
    cabac_intra_suffix_bins(enc_, ctx_, CTX_MB_TYPE_P_INTRA, type);
  } else if (b_slice_) {
    static const int kPrefix[6] = {1, 1, 1, 1, 0, 1};
    int inc = 0;
    for (int n : {a, b})
      if (n >= 0 && !mbs_[n].skip && !mbs_[n].direct16) ++inc;
    for (int k = 0; k < 6; ++k) enc_.decision(ctx_[CTX_MB_TYPE_B + (k == 0 ? inc : k < 3 ? k + 2 : 5)], kPrefix[k]);
    cabac_intra_suffix_bins(enc_, ctx_, CTX_MB_TYPE_B_INTRA, type);
  } else {
    int inc = (a >= 0 && mbs_[a].kind != K_I4X4) + (b >= 0 && mbs_[b].kind != K_I4X4);
    cabac_intra_mb_type_bins(enc_, ctx_, inc, type);
  }
  if (mb.kind == K_PCM) {
    write_pcm(cur);
    return;
  }

  // Intra4x4PredMode of each block, clause 8.3.1.1
  if (mb.kind == K_I4X4)
    for (int blk = 0; blk < 16; ++blk) {
      int xA, yA, xB, yB, xD, yD;
      int ma = locate(cur, kBlkX[blk] - 1, kBlkY[blk], 16, 16, xA, yA);
      int mb_above = locate(cur, kBlkX[blk], kBlkY[blk] - 1, 16, 16, xB, yB);
      int md = locate(cur, kBlkX[blk] - 1, kBlkY[blk] - 1, 16, 16, xD, yD);
      std::vector<int> ok = {2};
      if (mb_above >= 0) ok.insert(ok.end(), {0, 3, 7});
      if (ma >= 0) ok.insert(ok.end(), {1, 8});
      if (ma >= 0 && mb_above >= 0 && md >= 0) ok.insert(ok.end(), {4, 5, 6});
      int mode = ok[rnd(0, static_cast<int>(ok.size()) - 1)];
      int pred = 2;
      if (ma >= 0 && mb_above >= 0) {
        int mode_a = mbs_[ma].kind == K_I4X4 ? mbs_[ma].modes[blk_at(xA, yA)] : 2;
        int mode_b = mbs_[mb_above].kind == K_I4X4 ? mbs_[mb_above].modes[blk_at(xB, yB)] : 2;
        pred = std::min(mode_a, mode_b);
      }
      enc_.decision(ctx_[CTX_PREV_INTRA_MODE], mode == pred);
      if (mode != pred) {
        int rem = mode < pred ? mode : mode - 1;
        for (int k = 0; k < 3; ++k) enc_.decision(ctx_[CTX_REM_INTRA_MODE], (rem >> k) & 1);
      }
      mb.modes[blk] = mode;
    }

  // intra_chroma_pred_mode
  {
    std::vector<int> ok = {0};
    if (a >= 0) ok.push_back(1);
    if (b >= 0) ok.push_back(2);
    if (a >= 0 && b >= 0 && d >= 0) ok.push_back(3);
    mb.chroma_mode = ok[rnd(0, static_cast<int>(ok.size()) - 1)];
    int chroma_inc = 0;
    for (int n : {a, b})
      if (n >= 0 && mbs_[n].kind != K_PCM && mbs_[n].chroma_mode != 0) ++chroma_inc;
    cabac_chroma_mode_bins(enc_, ctx_, chroma_inc, mb.chroma_mode);
  }
  write_coded_part(cur, qp, cbp_chroma);
}

// coded_block_pattern (clause 9.3.3.1.1.4), mb_qp_delta and the residual
void CabacMbaffWriter::write_coded_part(int cur, int& qp, int cbp_chroma) {
  CabacMbaffMb& mb = mbs_[cur];
  int a = neighbour(cur, -1, 0), b = neighbour(cur, 0, -1);
  if (mb.kind != K_I16X16) {
    int luma = 0;
    for (int b8 = 0; b8 < 4; ++b8)
      if (chance(opt_.coded_pct)) luma |= 1 << b8;
    mb.cbp = luma | (cbp_chroma << 4);
    for (int b8 = 0; b8 < 4; ++b8) {
      int cond[2];
      for (int n = 0; n < 2; ++n) {
        int xW, yW;
        int m = locate(cur, (b8 % 2) * 8 - (n == 0), (b8 / 2) * 8 - (n == 1), 16, 16, xW, yW);
        int b8n = 2 * (yW / 8) + xW / 8;
        if (m < 0 || mbs_[m].kind == K_PCM)
          cond[n] = 0;
        else
          cond[n] = ((mbs_[m].cbp >> b8n) & 1) == 0;
      }
      enc_.decision(ctx_[CTX_CBP_LUMA + cond[0] + 2 * cond[1]], (luma >> b8) & 1);
    }
    int c[2][2];
    for (int n = 0; n < 2; ++n) {
      int m = n == 0 ? a : b;
      int v = m < 0 ? 0 : mbs_[m].kind == K_PCM ? 2 : mbs_[m].cbp >> 4;
      c[n][0] = v != 0;
      c[n][1] = v == 2;
    }
    enc_.decision(ctx_[CTX_CBP_CHROMA + c[0][0] + 2 * c[1][0]], cbp_chroma != 0);
    if (cbp_chroma) enc_.decision(ctx_[CTX_CBP_CHROMA + 4 + c[0][1] + 2 * c[1][1]], cbp_chroma == 2);
  } else {
    mb.cbp = (mb.luma_ac ? 15 : 0) | (cbp_chroma << 4);
  }

  // mb_qp_delta, whose previous macroblock in decoding order is cur - 1 of the same slice
  if (mb.kind == K_I16X16 || mb.cbp) {
    int delta = mb.planned_delta;
    if (mbaff_ && !opt_.deltas_given) {
      delta = chance(30) ? rnd(-4, 4) : 0;
      if (qp + delta < opt_.qp_min || qp + delta > opt_.qp_max) delta = 0;
    }
    if (qp + delta < 0 || qp + delta > 51) error = "mb_qp_delta leaves QP 0 to 51 at macroblock " + std::to_string(cur);
    int delta_inc = cur > 0 && same_slice(cur - 1, cur) && mbs_[cur - 1].qp_delta != 0;
    cabac_qp_delta_bins(enc_, ctx_, delta_inc, delta);
    mb.qp_delta = delta;
    qp += delta;
  } else if (mb.planned_delta) {
    error = "mb_qp_delta on macroblock " + std::to_string(cur) + ", which codes no residual";
  }

  // residual blocks
  if (mb.kind == K_I16X16) {
    write_residual(cur, CAT_LUMA_DC, 0, 0, 16);
    if (mb.luma_ac)
      for (int blk = 0; blk < 16; ++blk) write_residual(cur, CAT_LUMA_AC, 0, blk, 15);
  } else {
    for (int blk = 0; blk < 16; ++blk)
      if ((mb.cbp >> (blk / 4)) & 1) write_residual(cur, CAT_LUMA_4X4, 0, blk, 16);
  }
  if (cbp_chroma)
    for (int comp = 0; comp < 2; ++comp) write_residual(cur, CAT_CHROMA_DC, comp, 0, 4);
  if (cbp_chroma == 2)
    for (int comp = 0; comp < 2; ++comp)
      for (int blk = 0; blk < 4; ++blk) write_residual(cur, CAT_CHROMA_AC, comp, blk, 15);
}

// mb_field_decoding_flag, from the left and upper pairs of the slice
void CabacMbaffWriter::write_field_flag(int top, bool field) {
  int pair = top / 2, inc = 0;
  int left = top - 2, above = top - 2 * width_mbs_;
  if (pair % width_mbs_ > 0 && same_slice(left, top)) inc += mbs_[left].field;
  if (pair / width_mbs_ > 0 && same_slice(above, top)) inc += mbs_[above].field;
  enc_.decision(ctx_[kCtxFieldFlag + inc], field);
}

// the flag of a pair that has not coded its own yet, clause 7.4.4
bool CabacMbaffWriter::inferred_field(int top) const {
  int pair = top / 2;
  int left = top - 2, above = top - 2 * width_mbs_;
  if (pair % width_mbs_ > 0 && same_slice(left, top)) return mbs_[left].field;
  if (pair / width_mbs_ > 0 && same_slice(above, top)) return mbs_[above].field;
  return false;
}

// condTermFlagA + 2 condTermFlagB of ref_idx_l0, clause 9.3.3.1.1.6
int CabacMbaffWriter::ref_idx_inc(int cur, int x, int y) const {
  int inc = 0;
  for (int n = 0; n < 2; ++n) {
    int xW, yW;
    int m = locate(cur, x - (n == 0), y - (n == 1), 16, 16, xW, yW);
    if (m < 0 || mbs_[m].kind != K_INTER || mbs_[m].skip) continue;
    int ref = mbs_[m].ref_idx[blk_at(xW, yW) / 4];
    bool frame_over_field = mbaff_ && !mbs_[cur].field && mbs_[m].field;
    if (ref > (frame_over_field ? 1 : 0)) inc += n ? 2 : 1;
  }
  return inc;
}

// absMvdComp of A plus B, clause 9.3.3.1.1.7, vertical values scaled between frame and field
int CabacMbaffWriter::mvd_sum(int cur, int x, int y, int comp) const {
  int sum = 0;
  for (int n = 0; n < 2; ++n) {
    int xW, yW;
    int m = locate(cur, x - (n == 0), y - (n == 1), 16, 16, xW, yW);
    if (m < 0 || mbs_[m].kind != K_INTER || mbs_[m].skip) continue;
    int v = std::abs(mbs_[m].mvd[blk_at(xW, yW)][comp]);
    if (comp == 1 && mbaff_ && !mbs_[cur].field && mbs_[m].field) v *= 2;
    if (comp == 1 && mbaff_ && mbs_[cur].field && !mbs_[m].field) v /= 2;
    sum += v;
  }
  return sum;
}

// P_L0_16x16, P_L0_L0_16x8, P_L0_L0_8x16 or P_8x8, every sub_mb_type
void CabacMbaffWriter::write_inter_mb(int cur, int& qp) {
  static const int kSubW[4] = {8, 8, 4, 4};
  static const int kSubH[4] = {8, 4, 8, 4};
  CabacMbaffMb& mb = mbs_[cur];
  int refs = num_ref_ * (mbaff_ && mb.field ? 2 : 1);
  int type = rnd(0, 3);
  cabac_p_mb_type_bins(enc_, ctx_, type);
  int sub[4] = {};
  if (type == 3)
    for (int& t : sub) {
      t = rnd(0, 3);
      cabac_p_sub_mb_type_bins(enc_, ctx_, t);
    }

  // partitions as x, y, width and height
  std::vector<std::vector<int>> parts;
  if (type == 0) parts = {{0, 0, 16, 16}};
  if (type == 1) parts = {{0, 0, 16, 8}, {0, 8, 16, 8}};
  if (type == 2) parts = {{0, 0, 8, 16}, {8, 0, 8, 16}};
  if (type == 3) parts = {{0, 0, 8, 8}, {8, 0, 8, 8}, {0, 8, 8, 8}, {8, 8, 8, 8}};

  for (const auto& part : parts) {
    int ref = refs > 1 ? rnd(0, refs - 1) : 0;
    if (refs > 1) cabac_ref_idx_bins(enc_, ctx_, ref_idx_inc(cur, part[0], part[1]), ref);
    for (int b8 = 0; b8 < 4; ++b8)
      if ((b8 % 2) * 8 >= part[0] && (b8 % 2) * 8 < part[0] + part[2] && (b8 / 2) * 8 >= part[1] &&
          (b8 / 2) * 8 < part[1] + part[3])
        mb.ref_idx[b8] = ref;
  }

  for (size_t i = 0; i < parts.size(); ++i) {
    int w = type == 3 ? kSubW[sub[i]] : parts[i][2], h = type == 3 ? kSubH[sub[i]] : parts[i][3];
    for (int y = parts[i][1]; y < parts[i][1] + parts[i][3]; y += h)
      for (int x = parts[i][0]; x < parts[i][0] + parts[i][2]; x += w) {
        int value[2];
        for (int c = 0; c < 2; ++c) {
          value[c] = chance(5) ? rnd(-64, 64) : rnd(-opt_.mvd_max, opt_.mvd_max);
          cabac_mvd_bins(enc_, ctx_, c ? CTX_MVD_Y : CTX_MVD_X, mvd_sum(cur, x, y, c), value[c]);
        }
        for (int yy = y; yy < y + h; yy += 4)
          for (int xx = x; xx < x + w; xx += 4)
            for (int c = 0; c < 2; ++c) mb.mvd[blk_at(xx, yy)][c] = value[c];
      }
  }
  write_coded_part(cur, qp, opt_.coded_pct > 0 ? rnd(0, 2) : 0);
}

// one NAL unit per slice, each with its own SliceQPY, cabac_init_idc and
// filter controls
void CabacMbaffWriter::picture(std::vector<uint8_t>& out, int nal_header, int pps_id, bool idr, int idr_id,
                               int frame_num, int poc) {
  int count = static_cast<int>(mbs_.size());
  for (int first = 0, last = 0; first < count; first = last) {
    while (last < count && mbs_[last].slice == mbs_[first].slice) ++last;

    // slice header
    BitWriter bw;
    int qp = rnd(opt_.qp_min, opt_.qp_max);
    bw.ue(static_cast<uint32_t>(mbaff_ ? first / 2 : first));
    bw.ue(p_slice_ ? 5 : 7);  // one type for every slice of the picture
    bw.ue(static_cast<uint32_t>(pps_id));
    bw.u(4, static_cast<uint32_t>(frame_num & 15));
    bw.u(1, 0);  // field_pic_flag
    if (idr) bw.ue(static_cast<uint32_t>(idr_id));
    bw.u(8, static_cast<uint32_t>(poc & 255));
    bw.se(opt_.bottom_first ? -1 : 1);  // delta_pic_order_cnt_bottom
    if (p_slice_) {
      bw.u(1, 1);
      bw.ue(static_cast<uint32_t>(num_ref_ - 1));
      bw.u(1, 0);
    }
    if (idr) {
      bw.u(1, 0);
      bw.u(1, 0);
    } else {
      bw.u(1, 0);
    }
    int cabac_init_idc = p_slice_ ? rnd(0, 2) : 0;
    if (p_slice_) bw.ue(static_cast<uint32_t>(cabac_init_idc));
    bw.se(qp - pic_init_qp_);
    int idc = rnd(0, 2);
    bw.ue(static_cast<uint32_t>(idc));
    if (idc != 1) {
      bw.se(rnd(-3, 3));
      bw.se(rnd(-3, 3));
    }
    while (!bw.aligned()) bw.bit(1);

    // slice data
    hv::cabac_init_contexts(ctx_, p_slice_ ? hv::SLICE_P : hv::SLICE_I, cabac_init_idc, qp);
    enc_ = hv::CabacEncoder();
    enc_.start();
    if (!p_slice_) {
      for (int cur = first; cur < last; ++cur) {
        if (mbaff_ && cur % 2 == 0) write_field_flag(cur, mbs_[cur].field);
        write_mb(cur, qp);
        if (!mbaff_ || cur % 2) enc_.terminate(cur == last - 1);
      }
    }

    // The skip flags of a pair see the inferred field flag until the pair
    // codes its own, which a skipped top macroblock then takes as well.
    for (int top = first; p_slice_ && top < last; top += 2) {
      bool inferred = inferred_field(top);
      bool field = mbs_[top].skip && mbs_[top + 1].skip ? inferred : mbs_[top].field;
      mbs_[top].field = mbs_[top + 1].field = inferred;
      for (int cur = top; cur < top + 2; ++cur) {
        CabacMbaffMb& mb = mbs_[cur];
        int inc = 0;
        for (int n : {neighbour(cur, -1, 0), neighbour(cur, 0, -1)}) inc += n >= 0 && !mbs_[n].skip;
        enc_.decision(ctx_[CTX_SKIP_P + inc], mb.skip);
        if (!mb.skip) {
          if (cur == top || mbs_[top].skip) {
            write_field_flag(top, field);
            mbs_[top].field = mbs_[top + 1].field = field;
          }
          if (mb.kind == K_INTER)
            write_inter_mb(cur, qp);
          else
            write_mb(cur, qp);
        }
      }
      mbs_[top].field = mbs_[top + 1].field = field;
      enc_.terminate(top + 2 == last);
    }
    enc_.finish();
    std::vector<uint8_t> rbsp = bw.bytes();
    rbsp.insert(rbsp.end(), enc_.bytes().begin(), enc_.bytes().end());
    put_nal(out, nal_header, rbsp);
  }
}

// B_Direct_16x16, B_8x8 with four direct blocks or a 16x16 partition of
// list 0, list 1 or both. Direct and skipped neighbours count as having no
// reference index above 0 and no vector difference.
void CabacMbaffWriter::write_b_mb(int cur, int& qp) {
  CabacMbaffMb& mb = mbs_[cur];
  int left = neighbour(cur, -1, 0), above = neighbour(cur, 0, -1);
  int inc = 0;
  for (int n : {left, above})
    if (n >= 0 && !mbs_[n].skip && !mbs_[n].direct16) ++inc;
  int draw = rnd(0, 3);
  mb.direct16 = draw == 0;
  mb.b_pred = draw < 2 ? 0 : rnd(1, 3);
  enc_.decision(ctx_[CTX_MB_TYPE_B + inc], !mb.direct16);
  if (draw == 1) {
    enc_.decision(ctx_[CTX_MB_TYPE_B + 3], 1);
    enc_.decision(ctx_[CTX_MB_TYPE_B + 4], 1);
    for (int k = 0; k < 3; ++k) enc_.decision(ctx_[CTX_MB_TYPE_B + 5], 1);
    for (int k = 0; k < 4; ++k) enc_.decision(ctx_[CTX_SUB_TYPE_B], 0);
  } else if (mb.b_pred == 3) {
    enc_.decision(ctx_[CTX_MB_TYPE_B + 3], 1);
    enc_.decision(ctx_[CTX_MB_TYPE_B + 4], 0);
    for (int k = 0; k < 3; ++k) enc_.decision(ctx_[CTX_MB_TYPE_B + 5], 0);
  } else if (mb.b_pred) {
    enc_.decision(ctx_[CTX_MB_TYPE_B + 3], 0);
    enc_.decision(ctx_[CTX_MB_TYPE_B + 5], mb.b_pred == 2);
  }

  auto coded_neighbour = [&](int n, int list) {
    return n >= 0 && mbs_[n].kind == K_INTER && !mbs_[n].skip && ((mbs_[n].b_pred >> list) & 1);
  };
  for (int list = 0; list < 2; ++list) {
    mb.b_ref[list] = 0;
    if (!((mb.b_pred >> list) & 1) || num_ref_b_[list] < 2) continue;
    mb.b_ref[list] = rnd(0, num_ref_b_[list] - 1);
    int ref_inc = (coded_neighbour(left, list) && mbs_[left].b_ref[list] > 0) +
                  2 * (coded_neighbour(above, list) && mbs_[above].b_ref[list] > 0);
    cabac_ref_idx_bins(enc_, ctx_, ref_inc, mb.b_ref[list]);
  }
  for (int list = 0; list < 2; ++list) {
    if (!((mb.b_pred >> list) & 1)) continue;
    for (int c = 0; c < 2; ++c) {
      int sum = 0;
      for (int n : {left, above})
        if (coded_neighbour(n, list)) sum += std::abs(mbs_[n].b_mvd[list][c]);
      mb.b_mvd[list][c] = chance(5) ? rnd(-64, 64) : rnd(-opt_.mvd_max, opt_.mvd_max);
      cabac_mvd_bins(enc_, ctx_, c ? CTX_MVD_Y : CTX_MVD_X, sum, mb.b_mvd[list][c]);
    }
  }
  write_coded_part(cur, qp, opt_.coded_pct > 0 ? rnd(0, 2) : 0);
}

// parity 1 for a top and 2 for a bottom field; list 1 starts with the
// other-parity field of the frame before when --reorder is given
std::vector<uint8_t> CabacMbaffWriter::b_field(int parity, int frame_num, int poc, int num_ref0, int num_ref1) {
  BitWriter bw;
  int qp = rnd(opt_.qp_min, opt_.qp_max);
  bw.ue(0);
  bw.ue(6);
  bw.ue(0);
  bw.u(4, static_cast<uint32_t>(frame_num & 15));
  bw.u(1, 1);  // field_pic_flag
  bw.u(1, parity == 2);
  bw.u(8, static_cast<uint32_t>(poc & 255));
  bw.u(1, opt_.direct == "spatial" || (opt_.direct == "random" && chance(50)));
  bw.u(1, 1);
  bw.ue(static_cast<uint32_t>(num_ref0 - 1));
  bw.ue(static_cast<uint32_t>(num_ref1 - 1));
  bw.u(1, 0);
  bw.u(1, opt_.reorder);
  if (opt_.reorder) {
    bw.ue(0);
    bw.ue(2);
    bw.ue(3);
  }
  bw.u(1, 0);  // adaptive_ref_pic_marking_mode_flag
  int cabac_init_idc = rnd(0, 2);
  bw.ue(static_cast<uint32_t>(cabac_init_idc));
  bw.se(qp - pic_init_qp_);
  int idc = rnd(0, 2);
  bw.ue(static_cast<uint32_t>(idc));
  if (idc != 1) {
    bw.se(rnd(-3, 3));
    bw.se(rnd(-3, 3));
  }
  while (!bw.aligned()) bw.bit(1);

  num_ref_b_[0] = num_ref0;
  num_ref_b_[1] = num_ref1;
  hv::cabac_init_contexts(ctx_, hv::SLICE_B, cabac_init_idc, qp);
  enc_ = hv::CabacEncoder();
  enc_.start();
  int count = static_cast<int>(mbs_.size());
  for (int cur = 0; cur < count; ++cur) {
    CabacMbaffMb& mb = mbs_[cur];
    int inc = 0;
    for (int n : {neighbour(cur, -1, 0), neighbour(cur, 0, -1)}) inc += n >= 0 && !mbs_[n].skip;
    enc_.decision(ctx_[CTX_SKIP_B + inc], mb.skip);
    if (!mb.skip) {
      if (mb.kind == K_INTER)
        write_b_mb(cur, qp);
      else
        write_mb(cur, qp);
    }
    enc_.terminate(cur == count - 1);
  }
  enc_.finish();
  std::vector<uint8_t> rbsp = bw.bytes();
  rbsp.insert(rbsp.end(), enc_.bytes().begin(), enc_.bytes().end());
  return rbsp;
}

// An MBAFF I frame, then P frames as MBAFF frames and B frames as field
// pairs in the order I0 P2 B1 P4 B3, every picture a reference. List 0 of a
// B field holds every reference field, so temporal direct finds each field
// that the co-located frame refers to.
std::vector<uint8_t> CabacMbaffWriter::run_b_fields() {
  std::vector<uint8_t> out;
  pic_init_qp_ = rnd(opt_.qp_min, opt_.qp_max);
  put_nal(out, 0x67, sps(0, true));
  put_nal(out, 0x68, pps(0));
  int bottom_poc = opt_.bottom_first ? -1 : 1;
  for (int k = 0; k < opt_.frames; ++k) {
    int display = k == 0 ? 0 : k % 2 ? k + 1 : k - 1;
    int top_poc = 4 * display + (opt_.bottom_first ? 1 : 0);
    if (k == 0 || k % 2) {
      mbaff_ = true;
      b_slice_ = false;
      p_slice_ = k > 0;
      if (p_slice_) num_ref_ = rnd(1, std::min(k, opt_.refs));
      if (!plan(false)) return {};
      picture(out, k == 0 ? 0x65 : 0x61, 0, k == 0, 0, k, top_poc);
      if (!error.empty()) return {};
      continue;
    }
    for (int f = 0; f < 2; ++f) {
      int bottom = opt_.bottom_first ? 1 - f : f;
      int frames_before = f == 0 ? std::min(k, opt_.refs) : (k >= opt_.refs ? opt_.refs - 1 : k);
      int fields = 2 * frames_before + f;
      mbaff_ = false;
      p_slice_ = false;
      b_slice_ = true;
      if (!plan(false)) return {};
      std::vector<uint8_t> rbsp = b_field(bottom + 1, k, bottom ? top_poc + bottom_poc : top_poc,
                                          std::min(fields, 8), rnd(1, std::min(fields, 4)));
      if (!error.empty()) return {};
      put_nal(out, 0x61, rbsp);
    }
  }
  b_slice_ = false;
  return out;
}

// SPS and PPS 0 are MBAFF, 1 plain frames. Every picture is a reference
// frame, and the first MBAFF frame after a plain one is an IDR picture so
// that it can activate its own SPS.
std::vector<uint8_t> CabacMbaffWriter::run() {
  if (opt_.b_fields) return run_b_fields();
  std::vector<uint8_t> out;
  pic_init_qp_ = rnd(opt_.qp_min, opt_.qp_max);
  put_nal(out, 0x67, sps(0, true));
  if (opt_.lead_plain) put_nal(out, 0x67, sps(1, false));
  put_nal(out, 0x68, pps(0));
  if (opt_.lead_plain) put_nal(out, 0x68, pps(1));

  int frame_num = 0, idr_id = 0;
  if (opt_.lead_plain) {
    mbaff_ = false;
    if (!plan(true)) return {};
    picture(out, 0x65, 1, true, idr_id++, 0, 0);
    if (!error.empty()) return {};
  }
  mbaff_ = true;
  for (int k = 0; k < opt_.frames; ++k) {
    bool idr = k == 0;
    frame_num = idr ? 0 : frame_num + 1;
    p_slice_ = opt_.p_frames && k > 0;
    if (p_slice_) num_ref_ = rnd(1, std::min(k, opt_.refs));
    if (!plan(false)) return {};
    picture(out, idr ? 0x65 : 0x61, 0, idr, idr_id++, frame_num, 4 * k);
    if (!error.empty()) return {};
  }
  return out;
}

}  // namespace
