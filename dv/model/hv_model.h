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
  int ref_idx[2][4] = {};      // per 8x8 block, -1 when the list is unused
  int mvd[2][16][2] = {};      // per luma4x4BlkIdx, x then y

  // derived motion per luma4x4BlkIdx, ref_pic is a DPB index or -1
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
};

// one line of syntax fields
std::string format_mb(const MbRecord& m);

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

 private:
  friend class CabacSliceDecoder;
  bool decode_slice(const JobSlice& s, int first, int limit, const MemReader& mem, int& next, PictureResult& res);
  bool decode_mb_cavlc(BitReader& br, const JobSlice& s, MbRecord& mb, int& qp_pred, std::string& err);
  bool parse_intra_mb(BitReader& br, const JobSlice& s, MbRecord& mb, int mb_type, int& qp_pred, std::string& err);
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

  // clause 6.4.12 without MBAFF
  int mb_neighbour(const MbRecord& cur, int xN, int yN, int maxW, int maxH, int& xW, int& yW, bool for_conceal = false) const;
  bool mb_available_for_intra(int addr, const MbRecord& cur) const;

  // picture being decoded
  uint8_t& Y(int x, int y) { return unf_.y[y * unf_.width + x]; }
  uint8_t& C(int c, int x, int y) { return (c ? unf_.cr : unf_.cb)[y * unf_.cwidth + x]; }

  const PictureJob* job_ = nullptr;
  int W_ = 0, H_ = 0;  // macroblocks
  std::vector<MbRecord> mbs_;
  Frame unf_, pic_;
  Frame dpb_[17];
  // LevelScale by list, qP % 6 and raster position
  int ls4_[6][6][16];
  int ls8_[2][6][64];
};

}  // namespace hv
