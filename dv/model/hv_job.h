#pragma once
#include <cstdint>
#include <string>
#include <vector>

namespace hv {

enum PicStructure { PIC_FRAME = 0, PIC_TOP = 1, PIC_BOTTOM = 2, PIC_MBAFF = 3 };
enum HwSliceType { SLICE_P = 0, SLICE_B = 1, SLICE_I = 2 };

struct RefEntry {
  bool valid = false;
  int dpb = 0;
  int parity = 0;  // 0 frame, 1 top field, 2 bottom field
  bool long_term = false;
  int poc = 0;  // the smaller field POC for a frame
  int poc_top = 0, poc_bottom = 0;
};

struct WeightEntry {
  int luma_weight = 1, luma_offset = 0;
  int chroma_weight[2] = {1, 1}, chroma_offset[2] = {0, 0};
  bool luma_flag = false, chroma_flag = false;
};

// slice_cfg_t with its reference table
struct JobSlice {
  int slice_num = 0;
  bool last = false;
  bool entry_error = false;
  int first_mb = 0;
  uint64_t data_addr = 0;  // byte holding the first bit of slice_data()
  int data_bit = 0;        // 0 is the MSB
  uint64_t end_addr = 0;   // one past the NAL unit
  int slice_type = SLICE_I;
  int slice_qp = 26;
  int cabac_init_idc = 0;
  int num_ref_l0_minus1 = 0, num_ref_l1_minus1 = 0;
  bool direct_spatial = false;
  int deblock_idc = 0;
  int alpha_offset_div2 = 0, beta_offset_div2 = 0;
  uint64_t ref_table = 0;

  // reference table
  RefEntry ref_list[2][32];
  int luma_log2_weight_denom = 0, chroma_log2_weight_denom = 0;
  bool explicit_weights = false;
  WeightEntry weights[2][32];

  // driver side only
  int nal_unit_type = 0, nal_ref_idc = 0;
  int raw_slice_type = 0;  // slice_type % 5
  int data_zeros_before = 0;
  uint64_t nal_addr = 0;
};

// pic_cfg_t with the picture's tables and slices
struct PictureJob {
  int stream = 0;
  uint32_t seq = 0;
  int std = 0;
  int structure = PIC_FRAME;
  int chroma = 1;  // chroma_format_idc
  bool interlaced = false;
  bool reference = false;
  bool cabac = false;
  bool transform_8x8_mode = false;
  bool constrained_intra_pred = false;
  bool weighted_pred = false;
  int weighted_bipred_idc = 0;
  bool direct_8x8_inference = false;
  int cb_qp_offset = 0, cr_qp_offset = 0;
  int width_mbs = 0;
  int height_mbs = 0;  // of the frame, also for a field
  int pic_mbs = 0;     // half the frame for a field
  int target_dpb = 0;
  // S_CFG.N_DPB, no buffer is assigned to a DPB index from here on
  int n_dpb = 17;
  bool conceal_ref_valid = false;
  int conceal_ref_dpb = 0;
  int crop_x = 0, crop_y = 0, crop_width = 0, crop_height = 0;
  bool transform_bypass = false;  // qpprime_y_zero_transform_bypass_flag

  // raster order, fall-back rules applied
  uint8_t scaling4x4[6][16];
  uint8_t scaling8x8[2][64];

  int poc = 0, poc_top = 0, poc_bottom = 0;

  // addresses
  uint64_t bs_addr = 0;
  uint32_t bs_len = 0;
  int bs_bit = 0;
  uint64_t slice_list_addr = 0;
  uint64_t scaling_addr = 0;  // 0 for flat matrices
  uint64_t out_luma = 0, out_chroma = 0;
  uint32_t out_pitch = 0;

  // driver side only
  bool idr = false;
  int frame_num = 0;
  int bit_depth_luma = 8, bit_depth_chroma = 8;

  std::vector<JobSlice> slices;

  bool scaling_flat() const;
  bool field() const { return structure == PIC_TOP || structure == PIC_BOTTOM; }
  bool bottom() const { return structure == PIC_BOTTOM; }
  bool mbaff() const { return structure == PIC_MBAFF; }
};

std::string describe_job(const PictureJob& job);

}  // namespace hv
