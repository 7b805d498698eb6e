#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "hv_cabac.h"
#include "hv_model.h"
#include "hv_tables.h"

namespace hv {

namespace {

// ctxIdxOffset by syntax element, table 9-34
enum {
  CTX_MB_TYPE_I = 3,
  CTX_SKIP_P = 11,
  CTX_MB_TYPE_P = 14,
  CTX_MB_TYPE_P_INTRA = 17,
  CTX_SUB_TYPE_P = 21,
  CTX_SKIP_B = 24,
  CTX_MB_TYPE_B = 27,
  CTX_MB_TYPE_B_INTRA = 32,
  CTX_SUB_TYPE_B = 36,
  CTX_FIELD_DECODING = 70,
  CTX_MVD_X = 40,
  CTX_MVD_Y = 47,
  CTX_REF_IDX = 54,
  CTX_QP_DELTA = 60,
  CTX_CHROMA_MODE = 64,
  CTX_PREV_INTRA_MODE = 68,
  CTX_REM_INTRA_MODE = 69,
  CTX_CBP_LUMA = 73,
  CTX_CBP_CHROMA = 77,
  CTX_CODED_BLOCK = 85,
  CTX_SIG_FRAME = 105,
  CTX_LAST_FRAME = 166,
  CTX_ABS_LEVEL = 227,
  CTX_SIG_FIELD = 277,
  CTX_LAST_FIELD = 338,
  CTX_TRANSFORM_8X8 = 399,
  CTX_SIG_8X8_FRAME = 402,
  CTX_LAST_8X8_FRAME = 417,
  CTX_ABS_LEVEL_8X8 = 426,
  CTX_SIG_8X8_FIELD = 436,
  CTX_LAST_8X8_FIELD = 451,
};

// ctxBlockCat
enum { CAT_LUMA_DC = 0, CAT_LUMA_AC = 1, CAT_LUMA_4X4 = 2, CAT_CHROMA_DC = 3, CAT_CHROMA_AC = 4, CAT_LUMA_8X8 = 5 };

// ctxBlockCatOffset, table 9-40
const int kCodedBlockCatOffset[5] = {0, 4, 8, 12, 16};
const int kSigCatOffset[5] = {0, 15, 29, 44, 47};
const int kAbsCatOffset[5] = {0, 10, 20, 30, 39};

// prediction lists as a mask, bit 0 for list 0 and bit 1 for list 1
enum { PRED_L0 = 1, PRED_L1 = 2, PRED_BI = 3 };

// B mb_type 0 to 21, table 7-14
struct BPartition {
  int partition;  // 0 16x16, 1 16x8, 2 8x16
  int pred[2];
};
const BPartition kBTypes[22] = {
    {3, {0, 0}},           {0, {PRED_L0, 0}},     {0, {PRED_L1, 0}},     {0, {PRED_BI, 0}},
    {1, {PRED_L0, PRED_L0}}, {2, {PRED_L0, PRED_L0}}, {1, {PRED_L1, PRED_L1}}, {2, {PRED_L1, PRED_L1}},
    {1, {PRED_L0, PRED_L1}}, {2, {PRED_L0, PRED_L1}}, {1, {PRED_L1, PRED_L0}}, {2, {PRED_L1, PRED_L0}},
    {1, {PRED_L0, PRED_BI}}, {2, {PRED_L0, PRED_BI}}, {1, {PRED_L1, PRED_BI}}, {2, {PRED_L1, PRED_BI}},
    {1, {PRED_BI, PRED_L0}}, {2, {PRED_BI, PRED_L0}}, {1, {PRED_BI, PRED_L1}}, {2, {PRED_BI, PRED_L1}},
    {1, {PRED_BI, PRED_BI}}, {2, {PRED_BI, PRED_BI}},
};

// sub-macroblock shape (0 8x8, 1 8x4, 2 4x8, 3 4x4) and lists, tables 7-17 and 7-18
struct SubPartition {
  int shape;
  int pred;
};
const SubPartition kPSubTypes[4] = {{0, PRED_L0}, {1, PRED_L0}, {2, PRED_L0}, {3, PRED_L0}};
const SubPartition kBSubTypes[13] = {
    {0, 0},       {0, PRED_L0}, {0, PRED_L1}, {0, PRED_BI}, {1, PRED_L0}, {2, PRED_L0}, {1, PRED_L1},
    {2, PRED_L1}, {1, PRED_BI}, {2, PRED_BI}, {3, PRED_L0}, {3, PRED_L1}, {3, PRED_BI},
};
const int kShapeParts[4] = {1, 2, 2, 4};

// At one bin per cycle a macroblock with more bins exceeds the parse stage's cycle limit.
const uint64_t kParseCycleLimit = 16384;

// luma4x4BlkIdx to upper-left sample
const int kBlkX[16] = {0, 4, 0, 4, 8, 12, 8, 12, 0, 4, 0, 4, 8, 12, 8, 12};
const int kBlkY[16] = {0, 0, 4, 4, 0, 0, 4, 4, 8, 8, 12, 12, 8, 8, 12, 12};
inline int blk_index(int x, int y) { return 8 * (y / 8) + 4 * (x / 8) + 2 * ((y % 8) / 4) + ((x % 8) / 4); }
inline int clip3(int lo, int hi, int v) { return v < lo ? lo : v > hi ? hi : v; }

bool mode_needs_top(int m) { return m == 0 || m == 3 || m == 4 || m == 5 || m == 6 || m == 7; }
bool mode_needs_left(int m) { return m == 1 || m == 4 || m == 5 || m == 6 || m == 8; }
bool mode_needs_tl(int m) { return m == 4 || m == 5 || m == 6; }

bool is_skip(const MbRecord& m) { return m.kind == MB_P_SKIP || m.kind == MB_B_SKIP; }
bool is_intra_coded(const MbRecord& m) { return m.kind <= MB_IPCM; }

// 8x8 block of a B macroblock predicted in direct mode
bool is_direct(const MbRecord& m, int b8) {
  if (m.kind == MB_B_SKIP) return true;
  if (m.kind != MB_B) return false;
  return m.mb_type == 0 || (m.mb_type == 22 && m.sub_mb_type[b8] == 0);
}

}  // namespace

class CabacSliceDecoder {
 public:
  CabacSliceDecoder(H264Model& model, const JobSlice& slice, BitReader& br)
      : model_(model), job_(*model.job_), slice_(slice), br_(br), dec_(&br) {}

  bool run(int first, int limit, int& next, PictureResult& res);

 private:
  // bins, reported to on_cabac_bin with ctxIdx -1 for bypass bins
  int decision(int ctx_idx) { return trace(ctx_idx, dec_.decision(ctx_[ctx_idx])); }
  int bypass() { return trace(-1, dec_.bypass()); }
  int terminate() { return trace(276, dec_.terminate()); }
  int trace(int ctx_idx, int bin) {
    if (model_.on_cabac_bin) model_.on_cabac_bin(addr_, ctx_idx, bin);
    return bin;
  }

  const MbRecord* neighbour(const MbRecord& mb, int xN, int yN, int& xW, int& yW, int max_w = 16, int max_h = 16) const;
  const MbRecord* left(const MbRecord& mb) const;
  const MbRecord* above(const MbRecord& mb) const;

  bool macroblock(MbRecord& mb, int& qp_pred, std::string& err);
  bool intra_macroblock(MbRecord& mb, int mb_type, int& qp_pred, std::string& err);
  bool inter_prediction(MbRecord& mb, std::string& err);
  bool residual(MbRecord& mb, int& qp_pred, bool i16, int cbp_luma, int cbp_chroma, std::string& err);
  bool residual_block(MbRecord& mb, int cat, int comp, int blk, int max_coeff, int* coeff, int& count,
                      std::string& err);
  bool derive_intra_modes(MbRecord& mb, const int* prev_flag, const int* rem, std::string& err);

  // syntax elements
  bool skip_flag(const MbRecord& mb);
  bool field_decoding_flag(const MbRecord& mb);
  void start_mb(MbRecord& mb, int first);
  void set_skip(MbRecord& mb, int qp_pred);
  bool field_mb(const MbRecord& mb) const { return job_.field() || (model_.mbaff_ && mb.field); }
  int intra_mb_type(int ctx_offset, bool intra_slice, int ctx_inc);
  int mb_type_i(const MbRecord& mb);
  int mb_type_p();
  int mb_type_b(const MbRecord& mb);
  int sub_mb_type_p();
  int sub_mb_type_b();
  bool transform_8x8_flag(const MbRecord& mb);
  int chroma_pred_mode(const MbRecord& mb);
  void coded_block_pattern(const MbRecord& mb, int& luma, int& chroma);
  bool qp_delta(const MbRecord& mb, int& delta);
  bool ref_idx(const MbRecord& mb, int list, int x, int y, int& value);
  bool mvd(const MbRecord& mb, int list, int comp, int x, int y, int& value);
  bool coded_block_flag(const MbRecord& mb, int cat, int comp, int blk);
  int unary_exp_golomb_suffix(int k, bool& ok);

  H264Model& model_;
  const PictureJob& job_;
  const JobSlice& slice_;
  BitReader& br_;
  CabacDecoder dec_;
  CabacCtx ctx_[CABAC_NUM_CTX];
  int addr_ = 0;
};

const MbRecord* CabacSliceDecoder::neighbour(const MbRecord& mb, int xN, int yN, int& xW, int& yW, int max_w,
                                             int max_h) const {
  int a = model_.mb_neighbour(mb, xN, yN, max_w, max_h, xW, yW);
  if (a < 0) return nullptr;
  return a == mb.addr ? &mb : &model_.mbs_[a];
}

const MbRecord* CabacSliceDecoder::left(const MbRecord& mb) const {
  int xW, yW;
  return neighbour(mb, -1, 0, xW, yW);
}

const MbRecord* CabacSliceDecoder::above(const MbRecord& mb) const {
  int xW, yW;
  return neighbour(mb, 0, -1, xW, yW);
}

// mb_skip_flag, clause 9.3.3.1.1.1
bool CabacSliceDecoder::skip_flag(const MbRecord& mb) {
  const MbRecord* a = left(mb);
  const MbRecord* b = above(mb);
  int inc = (a && !is_skip(*a)) + (b && !is_skip(*b));
  return decision((slice_.slice_type == SLICE_P ? CTX_SKIP_P : CTX_SKIP_B) + inc) != 0;
}

// mb_field_decoding_flag, from the left and upper pairs
bool CabacSliceDecoder::field_decoding_flag(const MbRecord& mb) {
  const int pair = mb.addr / 2, w = model_.W_;
  int inc = 0;
  if (pair % w > 0 && model_.mbaff_pair_available(2 * (pair - 1), mb, false)) inc += model_.mbs_[2 * (pair - 1)].field;
  if (pair / w > 0 && model_.mbaff_pair_available(2 * (pair - w), mb, false)) inc += model_.mbs_[2 * (pair - w)].field;
  return decision(CTX_FIELD_DECODING + inc) != 0;
}

// I macroblock types 0 to 25, clause 9.3.2.5. The suffix of P and B slices
// shares fewer contexts than the I slice form.
int CabacSliceDecoder::intra_mb_type(int ctx_offset, bool intra_slice, int ctx_inc) {
  if (!decision(ctx_offset + ctx_inc)) return 0;
  if (terminate()) return 25;
  int luma_inc = intra_slice ? 3 : 1, chroma_inc = intra_slice ? 4 : 2, chroma2_inc = intra_slice ? 5 : 2;
  int mode1_inc = intra_slice ? 6 : 3, mode0_inc = intra_slice ? 7 : 3;
  int type = 1 + 12 * decision(ctx_offset + luma_inc);
  if (decision(ctx_offset + chroma_inc)) type += 4 + 4 * decision(ctx_offset + chroma2_inc);
  type += 2 * decision(ctx_offset + mode1_inc);
  type += decision(ctx_offset + mode0_inc);
  return type;
}

int CabacSliceDecoder::mb_type_i(const MbRecord& mb) {
  const MbRecord* a = left(mb);
  const MbRecord* b = above(mb);
  int inc = (a && a->kind != MB_I4X4 && a->kind != MB_I8X8) + (b && b->kind != MB_I4X4 && b->kind != MB_I8X8);
  return intra_mb_type(CTX_MB_TYPE_I, true, inc);
}

// P mb_type, 5 and above are intra
int CabacSliceDecoder::mb_type_p() {
  if (decision(CTX_MB_TYPE_P)) return 5 + intra_mb_type(CTX_MB_TYPE_P_INTRA, false, 0);
  if (!decision(CTX_MB_TYPE_P + 1)) return 3 * decision(CTX_MB_TYPE_P + 2);
  return 2 - decision(CTX_MB_TYPE_P + 3);
}

// B mb_type, 23 and above are intra
int CabacSliceDecoder::mb_type_b(const MbRecord& mb) {
  const MbRecord* a = left(mb);
  const MbRecord* b = above(mb);
  auto cond = [](const MbRecord* n) { return n && n->kind != MB_B_SKIP && !(n->kind == MB_B && n->mb_type == 0); };
  int inc = cond(a) + cond(b);
  if (!decision(CTX_MB_TYPE_B + inc)) return 0;
  if (!decision(CTX_MB_TYPE_B + 3)) return 1 + decision(CTX_MB_TYPE_B + 5);
  int bits = decision(CTX_MB_TYPE_B + 4) << 3;
  bits |= decision(CTX_MB_TYPE_B + 5) << 2;
  bits |= decision(CTX_MB_TYPE_B + 5) << 1;
  bits |= decision(CTX_MB_TYPE_B + 5);
  if (bits < 8) return bits + 3;
  if (bits == 13) return 23 + intra_mb_type(CTX_MB_TYPE_B_INTRA, false, 0);
  if (bits == 14) return 11;
  if (bits == 15) return 22;
  bits = (bits << 1) | decision(CTX_MB_TYPE_B + 5);
  return bits - 4;
}

int CabacSliceDecoder::sub_mb_type_p() {
  if (decision(CTX_SUB_TYPE_P)) return 0;
  if (!decision(CTX_SUB_TYPE_P + 1)) return 1;
  return decision(CTX_SUB_TYPE_P + 2) ? 2 : 3;
}

int CabacSliceDecoder::sub_mb_type_b() {
  if (!decision(CTX_SUB_TYPE_B)) return 0;
  if (!decision(CTX_SUB_TYPE_B + 1)) return 1 + decision(CTX_SUB_TYPE_B + 3);
  int type = 3;
  if (decision(CTX_SUB_TYPE_B + 2)) {
    if (decision(CTX_SUB_TYPE_B + 3)) return 11 + decision(CTX_SUB_TYPE_B + 3);
    type += 4;
  }
  type += 2 * decision(CTX_SUB_TYPE_B + 3);
  type += decision(CTX_SUB_TYPE_B + 3);
  return type;
}

bool CabacSliceDecoder::transform_8x8_flag(const MbRecord& mb) {
  const MbRecord* a = left(mb);
  const MbRecord* b = above(mb);
  int inc = (a && a->transform_8x8) + (b && b->transform_8x8);
  return decision(CTX_TRANSFORM_8X8 + inc) != 0;
}

int CabacSliceDecoder::chroma_pred_mode(const MbRecord& mb) {
  auto cond = [](const MbRecord* n) {
    return n && (n->kind == MB_I4X4 || n->kind == MB_I8X8 || n->kind == MB_I16X16) && n->chroma_mode != 0;
  };
  int inc = cond(left(mb)) + cond(above(mb));
  if (!decision(CTX_CHROMA_MODE + inc)) return 0;
  if (!decision(CTX_CHROMA_MODE + 3)) return 1;
  return decision(CTX_CHROMA_MODE + 3) ? 3 : 2;
}

// coded_block_pattern, clause 9.3.3.1.1.4
void CabacSliceDecoder::coded_block_pattern(const MbRecord& mb, int& luma, int& chroma) {
  luma = 0;
  for (int b8 = 0; b8 < 4; ++b8) {
    int x = (b8 % 2) * 8, y = (b8 / 2) * 8;
    int cond[2];
    for (int n = 0; n < 2; ++n) {
      int xW, yW;
      const MbRecord* m = n == 0 ? neighbour(mb, x - 1, y, xW, yW) : neighbour(mb, x, y - 1, xW, yW);
      int b8n = 2 * (yW / 8) + xW / 8;
      if (!m)
        cond[n] = 0;
      else if (m == &mb)
        cond[n] = ((luma >> b8n) & 1) == 0;
      else
        cond[n] = ((m->cbp >> b8n) & 1) == 0;
    }
    luma |= decision(CTX_CBP_LUMA + cond[0] + 2 * cond[1]) << b8;
  }
  chroma = 0;
  if (job_.chroma != 1 && job_.chroma != 2) return;
  const MbRecord* a = left(mb);
  const MbRecord* b = above(mb);
  int ca = a ? a->cbp / 16 : 0, cb = b ? b->cbp / 16 : 0;
  if (!decision(CTX_CBP_CHROMA + (ca != 0) + 2 * (cb != 0))) return;
  chroma = 1 + decision(CTX_CBP_CHROMA + 4 + (ca == 2) + 2 * (cb == 2));
}

// mb_qp_delta, the previous macroblock of the slice in decoding order
bool CabacSliceDecoder::qp_delta(const MbRecord& mb, int& delta) {
  int inc = 0;
  if (mb.addr > 0 && !mb.first_in_slice) {
    const MbRecord& prev = model_.mbs_[mb.addr - 1];
    inc = prev.decoded && !prev.concealed && prev.mb_qp_delta != 0;
  }
  int k = 0;
  if (decision(CTX_QP_DELTA + inc)) {
    k = 1;
    while (decision(CTX_QP_DELTA + (k == 1 ? 2 : 3))) {
      if (++k > 52) return false;
    }
  }
  delta = (k & 1) ? (k + 1) / 2 : -(k / 2);
  return delta <= 25;
}

// ref_idx for the partition whose upper-left 4x4 block is at (x, y)
bool CabacSliceDecoder::ref_idx(const MbRecord& mb, int list, int x, int y, int& value) {
  int cond[2];
  for (int n = 0; n < 2; ++n) {
    int xW, yW;
    const MbRecord* m = n == 0 ? neighbour(mb, 4 * x - 1, 4 * y, xW, yW) : neighbour(mb, 4 * x, 4 * y - 1, xW, yW);
    int b8 = 2 * (yW / 8) + xW / 8;
    // a field neighbour of a frame macroblock counts its fields
    int zero_max = model_.mbaff_ && m && !mb.field && m->field ? 1 : 0;
    cond[n] = m && (m->kind == MB_P || m->kind == MB_B) && !is_direct(*m, b8) && m->ref_idx[list][b8] > zero_max;
  }
  int k = 0;
  if (decision(CTX_REF_IDX + cond[0] + 2 * cond[1])) {
    k = 1;
    while (decision(CTX_REF_IDX + (k == 1 ? 4 : 5))) {
      if (++k > 31) return false;
    }
  }
  value = k;
  return true;
}

int CabacSliceDecoder::unary_exp_golomb_suffix(int k, bool& ok) {
  int value = 0;
  while (bypass()) {
    value += 1 << k;
    if (++k > 24) {
      ok = false;
      return 0;
    }
  }
  while (k--) value += bypass() << k;
  return value;
}

// mvd component for the partition whose upper-left 4x4 block is at (x, y)
bool CabacSliceDecoder::mvd(const MbRecord& mb, int list, int comp, int x, int y, int& value) {
  int sum = 0;
  for (int n = 0; n < 2; ++n) {
    int xW, yW;
    const MbRecord* m = n == 0 ? neighbour(mb, 4 * x - 1, 4 * y, xW, yW) : neighbour(mb, 4 * x, 4 * y - 1, xW, yW);
    if (!m || (m->kind != MB_P && m->kind != MB_B)) continue;
    int v = std::abs(m->mvd[list][blk_index(xW, yW)][comp]);
    if (comp == 1 && model_.mbaff_ && m->field != mb.field) v = mb.field ? v >> 1 : v * 2;
    sum += v;
  }
  int base = comp ? CTX_MVD_Y : CTX_MVD_X;
  int inc = sum < 3 ? 0 : sum > 32 ? 2 : 1;
  int prefix = 0;
  if (decision(base + inc)) {
    prefix = 1;
    while (prefix < 9 && decision(base + (prefix < 4 ? prefix + 2 : 6))) ++prefix;
  }
  bool ok = true;
  int abs_value = prefix;
  if (prefix == 9) abs_value += unary_exp_golomb_suffix(3, ok);
  if (!ok) return false;
  value = abs_value && bypass() ? -abs_value : abs_value;
  return value >= -32768 && value <= 32767;
}

// coded_block_flag, clause 9.3.3.1.1.9
bool CabacSliceDecoder::coded_block_flag(const MbRecord& mb, int cat, int comp, int blk) {
  bool intra = is_intra_coded(mb);
  int cond[2];
  for (int n = 0; n < 2; ++n) {
    int xW = 0, yW = 0;
    const MbRecord* m = nullptr;
    if (cat == CAT_LUMA_DC || cat == CAT_CHROMA_DC) {
      m = n == 0 ? left(mb) : above(mb);
    } else if (cat == CAT_CHROMA_AC) {
      int x = (blk % 2) * 4, y = (blk / 2) * 4;
      m = n == 0 ? neighbour(mb, x - 1, y, xW, yW, 8, 8) : neighbour(mb, x, y - 1, xW, yW, 8, 8);
    } else {
      int x = kBlkX[blk], y = kBlkY[blk];
      m = n == 0 ? neighbour(mb, x - 1, y, xW, yW) : neighbour(mb, x, y - 1, xW, yW);
    }
    if (!m) {
      cond[n] = intra;
      continue;
    }
    if (m->kind == MB_IPCM) {
      cond[n] = 1;
      continue;
    }
    if (is_skip(*m)) {
      cond[n] = 0;
      continue;
    }
    switch (cat) {
      case CAT_LUMA_DC:
        cond[n] = m->kind == MB_I16X16 && m->total_luma_dc > 0;
        break;
      case CAT_CHROMA_DC:
        cond[n] = m->cbp / 16 != 0 && m->total_cdc[comp] > 0;
        break;
      case CAT_CHROMA_AC:
        cond[n] = m->cbp / 16 == 2 && m->total_cac[comp][2 * (yW / 4) + xW / 4] > 0;
        break;
      default: {
        int b = blk_index(xW, yW);
        cond[n] = ((m->cbp >> (b / 4)) & 1) && m->total_luma[b] > 0;
      }
    }
  }
  return decision(CTX_CODED_BLOCK + kCodedBlockCatOffset[cat] + cond[0] + 2 * cond[1]) != 0;
}

// residual_block_cabac, clause 7.3.5.3.3. Levels are returned in scan order.
bool CabacSliceDecoder::residual_block(MbRecord& mb, int cat, int comp, int blk, int max_coeff, int* coeff,
                                       int& count, std::string& err) {
  for (int i = 0; i < max_coeff; ++i) coeff[i] = 0;
  count = 0;
  if (cat != CAT_LUMA_8X8 && !coded_block_flag(mb, cat, comp, blk)) return true;

  // significance map
  bool field = field_mb(mb);
  int sig_base, last_base, abs_base;
  if (cat == CAT_LUMA_8X8) {
    sig_base = field ? CTX_SIG_8X8_FIELD : CTX_SIG_8X8_FRAME;
    last_base = field ? CTX_LAST_8X8_FIELD : CTX_LAST_8X8_FRAME;
    abs_base = CTX_ABS_LEVEL_8X8;
  } else {
    sig_base = (field ? CTX_SIG_FIELD : CTX_SIG_FRAME) + kSigCatOffset[cat];
    last_base = (field ? CTX_LAST_FIELD : CTX_LAST_FRAME) + kSigCatOffset[cat];
    abs_base = CTX_ABS_LEVEL + kAbsCatOffset[cat];
  }
  bool sig[64] = {};
  int num = max_coeff;
  for (int i = 0; i < max_coeff - 1; ++i) {
    int sig_inc, last_inc;
    if (cat == CAT_LUMA_8X8) {
      sig_inc = kCabacSig8x8[field][i];
      last_inc = kCabacLast8x8[i];
    } else if (cat == CAT_CHROMA_DC) {
      sig_inc = last_inc = std::min(i, 2);
    } else {
      sig_inc = last_inc = i;
    }
    if (decision(sig_base + sig_inc)) {
      sig[i] = true;
      if (decision(last_base + last_inc)) {
        num = i + 1;
        break;
      }
    }
  }
  if (num == max_coeff) sig[max_coeff - 1] = true;

  // levels in reverse scan order
  int eq1 = 0, gt1 = 0;
  int gt1_cap = cat == CAT_CHROMA_DC ? 3 : 4;
  for (int i = num - 1; i >= 0; --i) {
    if (!sig[i]) continue;
    int prefix = 0;
    if (decision(abs_base + (gt1 ? 0 : std::min(4, 1 + eq1)))) {
      prefix = 1;
      int inc = 5 + std::min(gt1_cap, gt1);
      while (prefix < 14 && decision(abs_base + inc)) ++prefix;
    }
    bool ok = true;
    int abs_minus1 = prefix;
    if (prefix == 14) abs_minus1 += unary_exp_golomb_suffix(0, ok);
    if (!ok || abs_minus1 > 32767) {
      err = "coefficient level out of range";
      return false;
    }
    if (abs_minus1 == 0)
      ++eq1;
    else
      ++gt1;
    int level = abs_minus1 + 1;
    if (bypass()) level = -level;
    if (level > 32767) {
      err = "coefficient level out of range";
      return false;
    }
    coeff[i] = level;
    ++count;
  }
  return true;
}

// Intra4x4PredMode and Intra8x8PredMode, clauses 8.3.1.1 and 8.3.2.1
bool CabacSliceDecoder::derive_intra_modes(MbRecord& mb, const int* prev_flag, const int* rem, std::string& err) {
  int nblk = mb.transform_8x8 ? 4 : 16;
  for (int i = 0; i < nblk; ++i) {
    int x = mb.transform_8x8 ? (i % 2) * 8 : kBlkX[i];
    int y = mb.transform_8x8 ? (i / 2) * 8 : kBlkY[i];
    int xa, ya, xb, yb;
    int a = model_.mb_neighbour(mb, x - 1, y, 16, 16, xa, ya);
    int b = model_.mb_neighbour(mb, x, y - 1, 16, 16, xb, yb);
    bool dc_pred = a < 0 || b < 0 || !model_.mb_available_for_intra(a, mb) || !model_.mb_available_for_intra(b, mb);
    int mode_n[2];
    for (int n = 0; n < 2; ++n) {
      int addr = n == 0 ? a : b;
      int xn = n == 0 ? xa : xb, yn = n == 0 ? ya : yb;
      if (dc_pred) {
        mode_n[n] = 2;
        continue;
      }
      const MbRecord& m = addr == mb.addr ? mb : model_.mbs_[addr];
      if (m.kind == MB_I4X4) {
        if (!mb.transform_8x8)
          mode_n[n] = m.intra_modes[blk_index(xn, yn)];
        else {
          bool mixed = model_.mbaff_ && n == 0 && i == 2 && !mb.field && m.field;
          mode_n[n] = m.intra_modes[(2 * (yn / 8) + xn / 8) * 4 + (n == 0 ? (mixed ? 3 : 1) : 2)];
        }
      } else if (m.kind == MB_I8X8) {
        mode_n[n] = m.intra_modes[(2 * (yn / 8) + xn / 8) * 4];
      } else {
        mode_n[n] = 2;
      }
    }
    int pred = std::min(mode_n[0], mode_n[1]);
    int mode = prev_flag[i] ? pred : (rem[i] < pred ? rem[i] : rem[i] + 1);
    if (mb.transform_8x8)
      for (int k = 0; k < 4; ++k) mb.intra_modes[i * 4 + k] = mode;
    else
      mb.intra_modes[i] = mode;
  }

  // a mode that needs unavailable samples is a syntax error
  int xW, yW;
  auto avail = [&](int xN, int yN) {
    int a = model_.mb_neighbour(mb, xN, yN, 16, 16, xW, yW);
    return a >= 0 && model_.mb_available_for_intra(a, mb);
  };
  for (int i = 0; i < nblk; ++i) {
    int x = mb.transform_8x8 ? (i % 2) * 8 : kBlkX[i];
    int y = mb.transform_8x8 ? (i / 2) * 8 : kBlkY[i];
    int m = mb.intra_modes[mb.transform_8x8 ? i * 4 : i];
    bool t = avail(x, y - 1), l = avail(x - 1, y), tl = avail(x - 1, y - 1);
    if ((mode_needs_top(m) && !t) || (mode_needs_left(m) && !l) || (mode_needs_tl(m) && !tl)) {
      err = "Intra NxN prediction mode needs unavailable samples";
      return false;
    }
  }
  return true;
}

// macroblock_layer of an I macroblock type 0 to 25
bool CabacSliceDecoder::intra_macroblock(MbRecord& mb, int mb_type, int& qp_pred, std::string& err) {
  int xW, yW;
  if (mb_type == 25) {
    mb.kind = MB_IPCM;
    // libx264 sets one of these bits, so they are skipped unchecked
    while (!br_.byte_aligned()) br_.u1();
    for (int i = 0; i < 256; ++i) {
      int x = i % 16, y = i / 16;
      mb.coef[blk_index(x, y)][(y % 4) * 4 + (x % 4)] = (int16_t)br_.u(8);
    }
    if (job_.chroma != 0) {
      for (int c = 0; c < 2; ++c)
        for (int i = 0; i < 64; ++i) {
          int x = i % 8, y = i / 8;
          mb.coef[BLK_CB_AC + 4 * c + 2 * (y / 4) + x / 4][(y % 4) * 4 + (x % 4)] = (int16_t)br_.u(8);
        }
    }
    if (br_.overrun()) {
      err = "read past the end of the NAL unit";
      return false;
    }
    dec_.start();
    mb.coef_sent = 0xffffu | (job_.chroma != 0 ? (0xffu << BLK_CB_AC) : 0u);
    mb.qp_y = qp_pred;
    for (int c = 0; c < 2; ++c) {
      int off = c ? job_.cr_qp_offset : job_.cb_qp_offset;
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

  bool i16 = mb_type >= 1;
  int cbp_luma = 0, cbp_chroma = 0;
  if (i16) {
    mb.kind = MB_I16X16;
    mb.i16_mode = (mb_type - 1) % 4;
    cbp_chroma = ((mb_type - 1) / 4) % 3;
    cbp_luma = mb_type >= 13 ? 15 : 0;
    for (int b = 0; b < 16; ++b) mb.intra_modes[b] = 2;
  } else {
    mb.transform_8x8 = job_.transform_8x8_mode && transform_8x8_flag(mb);
    mb.kind = mb.transform_8x8 ? MB_I8X8 : MB_I4X4;
    int nblk = mb.transform_8x8 ? 4 : 16;
    int prev_flag[16], rem[16];
    for (int i = 0; i < nblk; ++i) {
      prev_flag[i] = decision(CTX_PREV_INTRA_MODE);
      rem[i] = 0;
      if (!prev_flag[i])
        for (int k = 0; k < 3; ++k) rem[i] |= decision(CTX_REM_INTRA_MODE) << k;
    }
    if (!derive_intra_modes(mb, prev_flag, rem, err)) return false;
  }
  if (job_.chroma == 1 || job_.chroma == 2) mb.chroma_mode = chroma_pred_mode(mb);
  if (!i16) coded_block_pattern(mb, cbp_luma, cbp_chroma);
  mb.cbp = cbp_luma + 16 * cbp_chroma;

  auto avail = [&](int xN, int yN) {
    int a = model_.mb_neighbour(mb, xN, yN, 16, 16, xW, yW);
    return a >= 0 && model_.mb_available_for_intra(a, mb);
  };
  bool t = avail(0, -1), l = avail(-1, 0), tl = avail(-1, -1);
  if (i16) {
    int m = mb.i16_mode;
    if ((m == 0 && !t) || (m == 1 && !l) || (m == 3 && !(t && l && tl))) {
      err = "Intra16x16PredMode needs unavailable samples";
      return false;
    }
  }
  if (job_.chroma != 0) {
    int m = mb.chroma_mode;
    if ((m == 1 && !l) || (m == 2 && !t) || (m == 3 && !(t && l && tl))) {
      err = "intra_chroma_pred_mode needs unavailable samples";
      return false;
    }
  }
  return residual(mb, qp_pred, i16, cbp_luma, cbp_chroma, err);
}

// mb_pred and sub_mb_pred of P and B macroblocks
bool CabacSliceDecoder::inter_prediction(MbRecord& mb, std::string& err) {
  bool b_slice = slice_.slice_type == SLICE_B;
  const int fields = model_.mbaff_ && mb.field ? 2 : 1;
  int num_ref[2] = {fields * (slice_.num_ref_l0_minus1 + 1), b_slice ? fields * (slice_.num_ref_l1_minus1 + 1) : 0};
  for (int l = 0; l < 2; ++l)
    for (int k = 0; k < 4; ++k) mb.ref_idx[l][k] = -1;

  // partitions as rectangles of 4x4 blocks with their lists
  struct Part {
    int x, y, w, h, pred, b8;
  };
  Part parts[16];
  int nparts = 0;
  bool eight = (!b_slice && mb.mb_type == 3) || (b_slice && mb.mb_type == 22);
  int pred8[4] = {};
  if (eight) {
    mb.partition = 3;
    for (int k = 0; k < 4; ++k) mb.sub_mb_type[k] = b_slice ? sub_mb_type_b() : sub_mb_type_p();

    // ref_idx per 8x8 block, then mvd per sub-macroblock partition
    for (int k = 0; k < 4; ++k)
      pred8[k] = b_slice ? kBSubTypes[mb.sub_mb_type[k]].pred : kPSubTypes[mb.sub_mb_type[k]].pred;
    for (int l = 0; l < 2; ++l)
      for (int k = 0; k < 4; ++k) {
        if (!(pred8[k] & (1 << l))) continue;
        int v = 0;
        if (num_ref[l] > 1 && !ref_idx(mb, l, (k % 2) * 2, (k / 2) * 2, v)) {
          err = "ref_idx out of range";
          return false;
        }
        if (v >= num_ref[l]) {
          err = "ref_idx out of range";
          return false;
        }
        if (!slice_.ref_list[l][v / fields].valid) {
          err = "ref_idx names an invalid reference";
          return false;
        }
        mb.ref_idx[l][k] = v;
      }
    for (int k = 0; k < 4; ++k) {
      const SubPartition& sp = b_slice ? kBSubTypes[mb.sub_mb_type[k]] : kPSubTypes[mb.sub_mb_type[k]];
      if (!sp.pred) continue;
      int w = sp.shape == 0 || sp.shape == 1 ? 2 : 1, h = sp.shape == 0 || sp.shape == 2 ? 2 : 1;
      for (int p = 0; p < kShapeParts[sp.shape]; ++p) {
        int x = (k % 2) * 2 + (w == 1 ? p % 2 : 0), y = (k / 2) * 2 + (h == 1 ? (w == 1 ? p / 2 : p) : 0);
        parts[nparts++] = Part{x, y, w, h, sp.pred, k};
      }
    }
  } else {
    int shape = b_slice ? kBTypes[mb.mb_type].partition : mb.mb_type;
    mb.partition = shape;
    for (int p = 0; p < (shape == 0 ? 1 : 2); ++p) {
      int pred = b_slice ? kBTypes[mb.mb_type].pred[p] : PRED_L0;
      if (shape == 0)
        parts[nparts++] = Part{0, 0, 4, 4, pred, 0};
      else if (shape == 1)
        parts[nparts++] = Part{0, 2 * p, 4, 2, pred, 2 * p};
      else
        parts[nparts++] = Part{2 * p, 0, 2, 4, pred, p};
    }
    for (int l = 0; l < 2; ++l)
      for (int p = 0; p < nparts; ++p) {
        const Part& q = parts[p];
        if (!(q.pred & (1 << l))) continue;
        int v = 0;
        if (num_ref[l] > 1 && !ref_idx(mb, l, q.x, q.y, v)) {
          err = "ref_idx out of range";
          return false;
        }
        if (v >= num_ref[l]) {
          err = "ref_idx out of range";
          return false;
        }
        if (!slice_.ref_list[l][v / fields].valid) {
          err = "ref_idx names an invalid reference";
          return false;
        }
        for (int y = q.y / 2; y < (q.y + q.h) / 2; ++y)
          for (int x = q.x / 2; x < (q.x + q.w) / 2; ++x) mb.ref_idx[l][2 * y + x] = v;
      }
  }

  // mvd, written over the partition so that later partitions see it
  for (int l = 0; l < 2; ++l)
    for (int p = 0; p < nparts; ++p) {
      const Part& q = parts[p];
      if (!(q.pred & (1 << l))) continue;
      int v[2];
      for (int c = 0; c < 2; ++c)
        if (!mvd(mb, l, c, q.x, q.y, v[c])) {
          err = "mvd out of range";
          return false;
        }
      for (int y = q.y; y < q.y + q.h; ++y)
        for (int x = q.x; x < q.x + q.w; ++x) {
          int b = blk_index(4 * x, 4 * y);
          mb.mvd[l][b][0] = v[0];
          mb.mvd[l][b][1] = v[1];
        }
    }
  return true;
}

// mb_qp_delta and residual(0, 15)
bool CabacSliceDecoder::residual(MbRecord& mb, int& qp_pred, bool i16, int cbp_luma, int cbp_chroma,
                                 std::string& err) {
  mb.qp_y = qp_pred;
  if (cbp_luma > 0 || cbp_chroma > 0 || i16) {
    int d = 0;
    if (!qp_delta(mb, d)) {
      err = "mb_qp_delta out of range";
      return false;
    }
    mb.mb_qp_delta = d;
    mb.qp_y = (qp_pred + d + 52) % 52;
  }
  qp_pred = mb.qp_y;
  for (int c = 0; c < 2; ++c) {
    int off = c ? job_.cr_qp_offset : job_.cb_qp_offset;
    mb.qp_c[c] = kChromaQp[clip3(0, 51, mb.qp_y + off)];
  }

  bool field_scan = field_mb(mb);
  const uint8_t* scan4 = field_scan ? kField4x4 : kZigzag4x4;
  const uint8_t* scan8 = field_scan ? kField8x8 : kZigzag8x8;
  int lv[64];
  int count;
  if (i16) {
    if (!residual_block(mb, CAT_LUMA_DC, 0, 0, 16, lv, count, err)) return false;
    mb.total_luma_dc = (uint8_t)count;
    for (int k = 0; k < 16; ++k) mb.coef[BLK_LUMA_DC][scan4[k]] = (int16_t)lv[k];
    mb.coef_sent |= 1u << BLK_LUMA_DC;
    mb.luma_dc_nz = count > 0;
  }
  for (int b8 = 0; b8 < 4; ++b8) {
    if (!((cbp_luma >> b8) & 1)) continue;
    if (mb.transform_8x8) {
      if (!residual_block(mb, CAT_LUMA_8X8, 0, b8 * 4, 64, lv, count, err)) return false;
      int r8[64];
      for (int k = 0; k < 64; ++k) r8[scan8[k]] = lv[k];
      for (int q = 0; q < 4; ++q) {
        for (int k = 0; k < 16; ++k)
          mb.coef[b8 * 4 + q][k] = (int16_t)r8[((q / 2) * 4 + k / 4) * 8 + (q % 2) * 4 + k % 4];
        mb.total_luma[b8 * 4 + q] = (uint8_t)count;
        mb.coef_sent |= 1u << (b8 * 4 + q);
      }
      if (count) mb.luma_nz |= (uint16_t)(0xf << (b8 * 4));
      continue;
    }
    for (int i4 = 0; i4 < 4; ++i4) {
      int blk = b8 * 4 + i4;
      if (i16) {
        if (!residual_block(mb, CAT_LUMA_AC, 0, blk, 15, lv, count, err)) return false;
        for (int k = 0; k < 15; ++k) mb.coef[blk][scan4[k + 1]] = (int16_t)lv[k];
      } else {
        if (!residual_block(mb, CAT_LUMA_4X4, 0, blk, 16, lv, count, err)) return false;
        for (int k = 0; k < 16; ++k) mb.coef[blk][scan4[k]] = (int16_t)lv[k];
      }
      mb.total_luma[blk] = (uint8_t)count;
      mb.coef_sent |= 1u << blk;
      if (count) mb.luma_nz |= (uint16_t)(1u << blk);
    }
  }
  if (job_.chroma == 2) {
    err = "4:2:2 not supported";
    return false;
  }
  if (job_.chroma != 1) return true;
  if (cbp_chroma & 3) {
    for (int c = 0; c < 2; ++c) {
      if (!residual_block(mb, CAT_CHROMA_DC, c, 0, 4, lv, count, err)) return false;
      mb.total_cdc[c] = (uint8_t)count;
      for (int k = 0; k < 4; ++k) mb.coef[BLK_CB_DC + c][k] = (int16_t)lv[k];
      mb.coef_sent |= 1u << (BLK_CB_DC + c);
      if (count) mb.chroma_dc_nz |= (uint8_t)(1u << c);
    }
  }
  if (cbp_chroma & 2) {
    for (int c = 0; c < 2; ++c)
      for (int b = 0; b < 4; ++b) {
        if (!residual_block(mb, CAT_CHROMA_AC, c, b, 15, lv, count, err)) return false;
        mb.total_cac[c][b] = (uint8_t)count;
        for (int k = 0; k < 15; ++k) mb.coef[BLK_CB_AC + 4 * c + b][scan4[k + 1]] = (int16_t)lv[k];
        mb.coef_sent |= 1u << (BLK_CB_AC + 4 * c + b);
        if (count) (c == 0 ? mb.cb_ac_nz : mb.cr_ac_nz) |= (uint8_t)(1u << b);
      }
  }
  return true;
}

// macroblock_layer, clause 7.3.5
bool CabacSliceDecoder::macroblock(MbRecord& mb, int& qp_pred, std::string& err) {
  int type;
  int intra_base;
  if (slice_.slice_type == SLICE_I) {
    type = mb_type_i(mb);
    intra_base = 0;
    mb.kind = MB_I4X4;
  } else if (slice_.slice_type == SLICE_P) {
    type = mb_type_p();
    intra_base = 5;
    mb.kind = MB_P;
  } else {
    type = mb_type_b(mb);
    intra_base = 23;
    mb.kind = MB_B;
  }
  mb.mb_type = type;
  if (type >= intra_base) return intra_macroblock(mb, type - intra_base, qp_pred, err);

  // P and B
  for (int b = 0; b < 16; ++b) mb.intra_modes[b] = 2;
  bool b_slice = slice_.slice_type == SLICE_B;
  bool direct16 = b_slice && type == 0;
  bool small_parts = false;
  if (direct16) {
    mb.partition = 3;
    for (int l = 0; l < 2; ++l)
      for (int k = 0; k < 4; ++k) mb.ref_idx[l][k] = -1;
    small_parts = !job_.direct_8x8_inference;
  } else {
    if (!inter_prediction(mb, err)) return false;
    if (mb.partition == 3)
      for (int k = 0; k < 4; ++k) {
        int sub = mb.sub_mb_type[k];
        if (b_slice && sub == 0)
          small_parts |= !job_.direct_8x8_inference;
        else
          small_parts |= (b_slice ? kBSubTypes[sub].shape : kPSubTypes[sub].shape) != 0;
      }
  }
  int cbp_luma, cbp_chroma;
  coded_block_pattern(mb, cbp_luma, cbp_chroma);
  mb.cbp = cbp_luma + 16 * cbp_chroma;
  if (cbp_luma > 0 && job_.transform_8x8_mode && !small_parts) mb.transform_8x8 = transform_8x8_flag(mb);
  return residual(mb, qp_pred, false, cbp_luma, cbp_chroma, err);
}

// slice_data, clause 7.3.4
bool CabacSliceDecoder::run(int first, int limit, int& next, PictureResult& res) {
  int addr = first;
  auto fail = [&](const std::string& e) {
    char b[256];
    snprintf(b, sizeof b, "slice %d mb %d: %s", slice_.slice_num, addr, e.c_str());
    res.errors.push_back(b);
    next = addr;
    return false;
  };
  while (!br_.byte_aligned()) {
    if (br_.u1() != 1) return fail("cabac_alignment_one_bit is not one");
  }
  cabac_init_contexts(ctx_, slice_.slice_type, slice_.cabac_init_idc, slice_.slice_qp);
  dec_.start();
  bool inter_modelled = model_.options.inter_slices;
  if (slice_.slice_type != SLICE_I && !inter_modelled) res.unsupported = true;

  int qp_pred = slice_.slice_qp;
  const bool mbaff = model_.mbaff_;
  bool bottom_skip = false;  // skip flag of a bottom macroblock, read with its skipped top macroblock
  for (;;) {
    addr_ = addr;
    uint64_t first_bin = dec_.bins();
    MbRecord& mb = model_.mbs_[addr];
    int a = mb.addr, x = mb.mb_x, y = mb.mb_y;
    const bool top = addr % 2 == 0;
    const bool top_skipped = mbaff && !top && is_skip(model_.mbs_[addr - 1]);
    start_mb(mb, first);

    // The skip flags use the inferred mb_field_decoding_flag until the pair codes one.
    if (mbaff) mb.field = top ? model_.mbaff_inferred_field(mb) : model_.mbs_[addr - 1].field;
    std::string err;
    bool ok = true;
    bool skipped = false;
    if (slice_.slice_type != SLICE_I) skipped = top_skipped ? bottom_skip : skip_flag(mb);
    if (skipped) {
      set_skip(mb, qp_pred);
      if (mbaff && top) {
        // a skipped top macroblock takes the flag that the bottom one codes
        MbRecord& bottom = model_.mbs_[addr + 1];
        int bx = bottom.mb_x, by = bottom.mb_y;
        start_mb(bottom, first);
        bottom.mb_x = bx;
        bottom.mb_y = by;
        bottom.field = mb.field;
        addr_ = addr + 1;
        bottom_skip = skip_flag(bottom);
        if (!bottom_skip) mb.field = field_decoding_flag(bottom);
        addr_ = addr;
      }
    } else {
      if (mbaff && top) mb.field = field_decoding_flag(mb);
      ok = macroblock(mb, qp_pred, err);
    }
    if (ok && br_.overrun()) {
      ok = false;
      err = "read past the end of the NAL unit";
    }
    if (ok && dec_.bins() - first_bin > kParseCycleLimit) {
      ok = false;
      err = "macroblock needs more bins than the parse cycle limit";
    }
    if (!ok) {
      mb = MbRecord();
      mb.addr = a;
      mb.mb_x = x;
      mb.mb_y = y;
      return fail(err);
    }

    if (mb.pcm()) {
      model_.reconstruct_pcm(mb);
    } else if (is_intra_coded(mb)) {
      model_.reconstruct_intra(mb);
    } else if (inter_modelled) {
      model_.derive_motion(slice_, mb);
      model_.reconstruct_inter(slice_, mb);
    } else {
      model_.fill_unmodelled_inter(mb);
    }
    mb.decoded = true;

    // end_of_slice_flag, whose last bit read is the rbsp_stop_one_bit, follows
    // the bottom macroblock of each pair in MBAFF frames
    ++addr;
    if (mbaff && top) continue;
    int end = terminate();
    if (br_.overrun()) return fail("read past the end of the NAL unit");
    if (end) {
      // The rest of the byte is not checked, because libx264 sets its last
      // bit in every other picture. Only zero bytes and cabac_zero_words
      // may follow it.
      bool stop = dec_.last_bit() != 0;
      while (!br_.byte_aligned()) br_.u1();
      if (!stop || br_.more_rbsp_data()) return fail("slice data does not end in the last byte of the NAL unit");
      break;
    }
    if (addr >= limit) return fail("end_of_slice_flag is 0 at the last macroblock of the picture");
  }
  next = addr;
  return true;
}

void CabacSliceDecoder::start_mb(MbRecord& mb, int first) {
  int a = mb.addr, x = mb.mb_x, y = mb.mb_y;
  mb = MbRecord();
  mb.addr = a;
  mb.mb_x = x;
  mb.mb_y = y;
  mb.slice_num = slice_.slice_num;
  mb.first_in_slice = mb.addr == first;
  mb.deblock_idc = slice_.deblock_idc;
  mb.alpha_offset_div2 = slice_.alpha_offset_div2;
  mb.beta_offset_div2 = slice_.beta_offset_div2;
}

void CabacSliceDecoder::set_skip(MbRecord& mb, int qp_pred) {
  mb.kind = slice_.slice_type == SLICE_P ? MB_P_SKIP : MB_B_SKIP;
  mb.partition = slice_.slice_type == SLICE_P ? 0 : 3;
  for (int l = 0; l < 2; ++l)
    for (int k = 0; k < 4; ++k) mb.ref_idx[l][k] = slice_.slice_type == SLICE_P && l == 0 ? 0 : -1;
  for (int b = 0; b < 16; ++b) mb.intra_modes[b] = 2;
  mb.qp_y = qp_pred;
  for (int c = 0; c < 2; ++c) {
    int off = c ? job_.cr_qp_offset : job_.cb_qp_offset;
    mb.qp_c[c] = kChromaQp[clip3(0, 51, mb.qp_y + off)];
  }
}

bool H264Model::decode_slice_cabac(BitReader& br, const JobSlice& s, int first, int limit, int& next,
                                   PictureResult& res) {
  CabacSliceDecoder slice(*this, s, br);
  return slice.run(first, limit, next, res);
}

// Inter macroblocks of field pictures, and of every picture without
// inter_slices, keep their syntax and take the samples of the concealment
// reference, or 128 without one.
void H264Model::fill_unmodelled_inter(MbRecord& mb) {
  const PictureJob& job = *job_;
  bool copy = job.conceal_ref_valid && dpb_[job.conceal_ref_dpb].width == job.width_mbs * 16 &&
              dpb_[job.conceal_ref_dpb].height == job.height_mbs * 16;
  const Frame& rf = dpb_[job.conceal_ref_dpb];
  int fs = job.field() ? 2 : 1, fo = job.bottom() ? 1 : 0;
  int x0 = mb.mb_x * 16, y0 = mb.mb_y * 16;
  for (int yy = 0; yy < 16; ++yy)
    for (int xx = 0; xx < 16; ++xx) {
      uint8_t v = copy ? rf.y[((y0 + yy) * fs + fo) * rf.width + x0 + xx] : 128;
      Y(x0 + xx, y0 + yy) = v;
      mb.pix[blk_index(xx, yy)][(yy % 4) * 4 + xx % 4] = v;
    }
  for (int c = 0; c < 2; ++c)
    for (int yy = 0; yy < 8; ++yy)
      for (int xx = 0; xx < 8; ++xx) {
        const std::vector<uint8_t>& plane = c ? rf.cr : rf.cb;
        uint8_t v = copy && job.chroma != 0 ? plane[((mb.mb_y * 8 + yy) * fs + fo) * rf.cwidth + mb.mb_x * 8 + xx] : 128;
        C(c, mb.mb_x * 8 + xx, mb.mb_y * 8 + yy) = v;
        mb.pix[BLK_CB + 4 * c + 2 * (yy / 4) + xx / 4][(yy % 4) * 4 + xx % 4] = v;
      }
}

}  // namespace hv
