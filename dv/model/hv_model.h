#pragma once
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "hv_bitreader.h"
#include "hv_job.h"

namespace hv {

// mb_kind_e of hv_pkg
enum MbKind {
  MB_I4X4 = 0,
  MB_I8X8 = 1,
  MB_I16X16 = 2,
  MB_IPCM = 3,
  MB_P = 4,
  MB_B = 5,
  MB_P_SKIP = 6,
  MB_B_SKIP = 7,
  MB_CONCEAL = 8
};

// coefficient blocks of mb_syn_t
enum { BLK_LUMA_DC = 16, BLK_CB_DC = 17, BLK_CR_DC = 18, BLK_CB_AC = 19, BLK_CR_AC = 23, NUM_COEF_BLKS = 27 };
// residual and pixel blocks
enum { BLK_CB = 16, BLK_CR = 20, NUM_PIX_BLKS = 24 };

struct MbRecord {
  int addr = 0, mb_x = 0, mb_y = 0;
  int slice_num = -1;
  bool first_in_slice = false, last_in_slice = false, last_in_pic = false;
  bool decoded = false;  // decoded or concealed
  int kind = MB_CONCEAL;
  int mb_type = -1;  // as coded
  bool transform_8x8 = false;
  int i16_mode = 0;
  int intra_modes[16] = {};  // per luma4x4BlkIdx, 8x8 modes repeated
  int chroma_mode = 0;
  int cbp = 0;  // CodedBlockPatternLuma + 16 * CodedBlockPatternChroma
  int mb_qp_delta = 0;
  int qp_y = 0;  // running QPY for I_PCM
  int qp_c[2] = {0, 0};

  // TotalCoeff, 16 for I_PCM
  uint8_t total_luma[16] = {};
  uint8_t total_luma_dc = 0;
  uint8_t total_cdc[2] = {};
  uint8_t total_cac[2][4] = {};

  // non-zero flags
  uint16_t luma_nz = 0;
  bool luma_dc_nz = false;
  uint8_t chroma_dc_nz = 0;  // bit 0 Cb, bit 1 Cr
  uint8_t cb_ac_nz = 0, cr_ac_nz = 0;
  int deblock_idc = 0, alpha_offset_div2 = 0, beta_offset_div2 = 0;

  // data blocks, raster order within a block
  uint32_t coef_sent = 0;
  int16_t coef[NUM_COEF_BLKS][16] = {};
  uint32_t res_sent = 0;
  int16_t res[NUM_PIX_BLKS][16] = {};  // saturated to [-256, 255]
  uint8_t pix[NUM_PIX_BLKS][16] = {};  // before the loop filter

  // inter syntax as coded, lists 0 and 1
  bool field = false;          // mb_field_decoding_flag
  int partition = 0;           // 0 16x16, 1 16x8, 2 8x16, 3 8x8 (and direct 16x16)
  int sub_mb_type[4] = {};
  int ref_idx[2][4] = {};      // per 8x8 block as used (inferred and direct ones included), -1 when the list is unused
  int mvd[2][16][2] = {};      // per luma4x4BlkIdx, x then y

  // derived motion per luma4x4BlkIdx, ref_pic is a DPB index or -1, with
  // the parity in bits 6:5 (1 top, 2 bottom) for a field macroblock of an MBAFF frame
  int mv[2][16][2] = {};
  int ref_pic[2][16] = {{-1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1},
                        {-1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1}};

  bool concealed = false;
  bool pcm() const { return kind == MB_IPCM; }
  bool intra() const { return kind <= MB_IPCM || kind == MB_CONCEAL; }
};

// 4:2:0 planes, chroma 128 for monochrome
struct Frame {
  int width = 0, height = 0;
  int cwidth = 0, cheight = 0;
  std::vector<uint8_t> y, cb, cr;
  void alloc(int w, int h, int cw, int ch);
};

struct PictureResult {
  int mbs = 0;
  int concealed = 0;
  bool parse_error = false;  // CONCEALED unless a higher status applies
  bool unsupported = false;  // a P or B slice entry was met
  bool fence = false;        // a prediction named a DPB index not below N_DPB
  int skipped_slices = 0;
  std::vector<std::string> errors;
};

// The defaults are the hardware's rules. The other settings are diagnostics.
struct ModelOptions {
  // longest exp-golomb prefix in slice data
  int max_ue_leading_zeros = 15;
  // false conceals from neighbours of the same slice only
  bool conceal_any_slice = true;
  // false starts every slice with no zero bytes counted toward an emulation
  // prevention byte instead of reading the two bytes before data_addr
  bool epb_state_from_memory = true;
  // false conceals P and B slice entries and reports UNSUPPORTED
  bool inter_slices = false;
  // true lets hw_decode_picture decode CABAC descriptors instead of completing them with UNSUPPORTED
  bool hw_cabac = false;
  // true lets hw_decode_picture decode field and MBAFF descriptors instead of completing them with UNSUPPORTED
  bool hw_interlaced = false;
};

// motion store of one macroblock, as a DPB buffer holds it
struct MbMotion {
  int16_t mv[2][16][2] = {};
  uint8_t ref[2][4] = {};  // [4:0] DPB index, [5] bottom field, [6] long-term, [7] valid
  bool intra = true;
  bool field = false;
  bool field_pic = false;
  int8_t ref_idx[2][4] = {{-1, -1, -1, -1}, {-1, -1, -1, -1}};
};

// the first 148 bytes of a macroblock's motion store entry, blocks in luma4x4BlkIdx order
void motion_store_bytes(const MbMotion& m, uint8_t* out);
// the entry back from those bytes, vectors of an intra entry left zero
MbMotion motion_from_bytes(const uint8_t* in);

void idct4x4(const int* d, int* r);
// one line of samples across an edge, clause 8.7.2.3 and 8.7.2.4
void filter_edge_samples(uint8_t* q0p, int step, int bS, int qPav, int fa, int fb, bool chroma);
void idct8x8(const int* d, int* r);

// one line of syntax fields, with the inter fields of format_motion
std::string format_mb(const MbRecord& m);
std::string format_motion(const MbRecord& m);

class CabacSliceDecoder;

class H264Model {
 public:
  H264Model();
  ModelOptions options;
  // every macroblock in decoding order, before the loop filter
  std::function<void(const MbRecord&)> on_mb;
  // every CABAC bin in decoding order with its macroblock address and
  // ctxIdx, -1 for a bypass bin and 276 for a terminate bin
  std::function<void(int addr, int ctx_idx, int bin)> on_cabac_bin;

  // The filtered picture is stored in DPB frame job.target_dpb.
  PictureResult decode_picture(const PictureJob& job, const MemReader& mem);

  // last picture, a field picture alone at half height
  const std::vector<MbRecord>& records() const { return mbs_; }
  const Frame& unfiltered() const { return unf_; }
  const Frame& filtered() const { return pic_; }
  Frame& dpb(int i) { return dpb_[i]; }
  const Frame& dpb(int i) const { return dpb_[i]; }
  const std::vector<MbMotion>& motion(int i) const { return motion_[i]; }
  // A store as memory holds it, for a buffer that a picture left unwritten.
  // An empty store reads as intra.
  void load_motion(int i, const std::vector<MbMotion>& store, bool fields, int parities);

 private:
  friend class CabacSliceDecoder;
  bool decode_slice(const JobSlice& s, int first, int limit, const MemReader& mem, int& next, PictureResult& res);
  bool decode_mb_cavlc(BitReader& br, const JobSlice& s, MbRecord& mb, int& qp_pred, std::string& err);
  bool parse_intra_mb(BitReader& br, const JobSlice& s, MbRecord& mb, int mb_type, int& qp_pred, std::string& err);
  bool parse_residual_cavlc(BitReader& br, MbRecord& mb, bool i16, int cbp_luma, int cbp_chroma, std::string& err);
  bool read_residual_block(BitReader& br, int nC, int start, int end, int max_coeff, int* levels, int& total,
                           std::string& err);
  int nc_luma(const MbRecord& mb, int blk) const;
  int nc_chroma(const MbRecord& mb, int comp, int blk) const;
  void reconstruct_intra(MbRecord& mb);
  void reconstruct_pcm(MbRecord& mb);
  // CABAC slices, hv_model_cabac.cpp
  bool decode_slice_cabac(BitReader& br, const JobSlice& s, int first, int limit, int& next, PictureResult& res);
  void fill_unmodelled_inter(MbRecord& mb);
  void conceal_mb(MbRecord& mb, int slice_num, const JobSlice* s);
  void deblock_picture();
  void store_to_dpb();

  // inter macroblocks, hv_model_inter.cpp
  bool decode_inter_slice(BitReader& br, const JobSlice& s, int first, int limit, int& next, std::string& err);
  bool parse_inter_mb(BitReader& br, const JobSlice& s, MbRecord& mb, int mb_type, int& qp_pred, std::string& err);
  void derive_motion(const JobSlice& s, MbRecord& mb);
  void reconstruct_inter(const JobSlice& s, MbRecord& mb);
  void inter_edge_bs(const MbRecord& p, const MbRecord& q, int edge, bool vertical, int* bs) const;
  void store_motion();

  // clause 6.4.12
  int mb_neighbour(const MbRecord& cur, int xN, int yN, int maxW, int maxH, int& xW, int& yW, bool for_conceal = false) const;
  bool mb_available_for_intra(int addr, const MbRecord& cur) const;

  // MBAFF frames, hv_model_mbaff.cpp
  int mbaff_locate(const MbRecord& cur, int xN, int yN, int maxW, int maxH, int& xW, int& yW) const;
  bool mbaff_pair_available(int top, const MbRecord& cur, bool for_conceal) const;
  bool mbaff_inferred_field(const MbRecord& cur) const;
  void deblock_mbaff();
  const Frame& reference_field(int dpb, int bottom);

  // picture rows of a macroblock's row y, which interleave for a field macroblock of an MBAFF frame
  int luma_row(const MbRecord& mb, int y) const {
    return mbaff_ && mb.field ? (mb.mb_y & ~1) * 16 + (mb.mb_y & 1) + 2 * y : mb.mb_y * 16 + y;
  }
  int chroma_row(const MbRecord& mb, int y) const {
    return mbaff_ && mb.field ? (mb.mb_y & ~1) * 8 + (mb.mb_y & 1) + 2 * y : mb.mb_y * 8 + y;
  }

  // picture being decoded
  uint8_t& Y(int x, int y) { return unf_.y[y * unf_.width + x]; }
  uint8_t& C(int c, int x, int y) { return (c ? unf_.cr : unf_.cb)[y * unf_.cwidth + x]; }
  uint8_t& Ymb(const MbRecord& mb, int x, int y) { return Y(mb.mb_x * 16 + x, luma_row(mb, y)); }
  uint8_t& Cmb(const MbRecord& mb, int c, int x, int y) { return C(c, mb.mb_x * 8 + x, chroma_row(mb, y)); }
  // sample at (xN, yN) relative to a macroblock, found through clause 6.4.12
  int luma_at(const MbRecord& mb, int xN, int yN);
  int chroma_at(const MbRecord& mb, int c, int xN, int yN);

  const PictureJob* job_ = nullptr;
  bool mbaff_ = false;
  bool fence_ = false;
  int W_ = 0, H_ = 0;  // macroblocks
  // field views of DPB frames for MBAFF field macroblocks, by 2 * buffer + parity
  Frame field_view_[34];
  bool field_view_valid_[34] = {};
  std::vector<MbRecord> mbs_;
  Frame unf_, pic_;
  Frame dpb_[17];
  std::vector<MbMotion> motion_[17];
  // motion written by field pictures, and the parities (bit 0 top, bit 1 bottom) written so far
  bool motion_fields_[17] = {};
  int motion_parities_[17] = {};
  // LevelScale by list, qP % 6 and raster position
  int ls4_[6][6][16];
  int ls8_[2][6][64];
};

}  // namespace hv
