// Hahndorf-VDEC reference model: the picture job, i.e. everything the
// driver hands to the hardware for one coded picture (field or frame).
// Field names follow pic_cfg_t / slice_cfg_t of rtl/pkg/hv_pkg.sv.
#pragma once
#include <cstdint>
#include <string>
#include <vector>

namespace hv {

enum PicStructure { PIC_FRAME = 0, PIC_TOP = 1, PIC_BOTTOM = 2, PIC_MBAFF = 3 };
enum HwSliceType { SLICE_P = 0, SLICE_B = 1, SLICE_I = 2 };

// One entry of a reference picture list.
struct RefEntry {
  bool valid = false;     // false: "no reference picture"
  int dpb = 0;            // DPB index (0..16)
  int parity = 0;         // 0 frame, 1 top field, 2 bottom field
  bool long_term = false;
  int poc = 0;            // PicOrderCnt of the entry (frame: min of fields)
  int poc_top = 0, poc_bottom = 0;
};

struct WeightEntry {
  int luma_weight = 1, luma_offset = 0;
  int chroma_weight[2] = {1, 1}, chroma_offset[2] = {0, 0};
  bool luma_flag = false, chroma_flag = false;
};

// slice_cfg_t and what its reference table holds.
struct JobSlice {
  int slice_num = 0;
  bool last = false;
  bool entry_error = false;
  int first_mb = 0;
  uint64_t data_addr = 0;  // address of the byte holding the first bit of slice_data()
  int data_bit = 0;        // bit of that byte, 0 = MSB
  uint64_t end_addr = 0;   // one past the last byte of the NAL unit
  int slice_type = SLICE_I;  // HwSliceType
  int slice_qp = 26;
  int cabac_init_idc = 0;
  int num_ref_l0_minus1 = 0, num_ref_l1_minus1 = 0;
  bool direct_spatial = false;
  int deblock_idc = 0;
  int alpha_offset_div2 = 0, beta_offset_div2 = 0;
  uint64_t ref_table = 0;  // address of the reference table (serialised form)
  // reference table contents
  RefEntry ref_list[2][32];
  int luma_log2_weight_denom = 0, chroma_log2_weight_denom = 0;
  bool explicit_weights = false;
  WeightEntry weights[2][32];
  // not seen by the hardware, kept for diagnostics
  int nal_unit_type = 0, nal_ref_idc = 0;
  int raw_slice_type = 0;  // H.264 slice_type % 5 (3 SP, 4 SI are unsupported)
  int data_zeros_before = 0;
  uint64_t nal_addr = 0;
};

// pic_cfg_t plus the picture's tables.
struct PictureJob {
  int stream = 0;
  uint32_t seq = 0;
  int std = 0;  // D_CTRL.STD, 0 = H.264
  int structure = PIC_FRAME;  // PicStructure
  int chroma = 1;             // chroma_format_idc (0 mono, 1 4:2:0)
  bool interlaced = false;    // frame_mbs_only_flag == 0
  bool reference = false;     // nal_ref_idc != 0
  bool cabac = false;
  bool transform_8x8_mode = false;
  bool constrained_intra_pred = false;
  bool weighted_pred = false;
  int weighted_bipred_idc = 0;
  bool direct_8x8_inference = false;
  int cb_qp_offset = 0, cr_qp_offset = 0;
  int width_mbs = 0;   // PicWidthInMbs
  int height_mbs = 0;  // FrameHeightInMbs (of the frame, also for a field)
  int pic_mbs = 0;     // macroblocks in this picture (a field holds half)
  int target_dpb = 0;
  bool conceal_ref_valid = false;
  int conceal_ref_dpb = 0;
  int crop_x = 0, crop_y = 0, crop_width = 0, crop_height = 0;
  // Final scaling matrices after the fall-back rules, in raster order
  // (index 4*row+col / 8*row+col): 4x4 Intra Y, Cb, Cr, Inter Y, Cb, Cr;
  // 8x8 Intra Y, Inter Y.
  uint8_t scaling4x4[6][16];
  uint8_t scaling8x8[2][64];
  // picture order counts of the current picture (D_POC = poc)
  int poc = 0, poc_top = 0, poc_bottom = 0;
  // descriptor addresses (filled by serialise_job / read_job)
  uint64_t bs_addr = 0;  // D_BS_ADDR: first byte of the picture's NAL units
  uint32_t bs_len = 0;   // D_BS_LEN
  int bs_bit = 0;        // D_BS_BIT
  uint64_t slice_list_addr = 0;
  uint64_t scaling_addr = 0;  // 0: flat matrices
  uint64_t out_luma = 0, out_chroma = 0;
  uint32_t out_pitch = 0;
  // information for the harness, not part of the hardware configuration
  bool idr = false;
  int frame_num = 0;
  int bit_depth_luma = 8, bit_depth_chroma = 8;
  bool transform_bypass = false;  // qpprime_y_zero_transform_bypass_flag
  std::vector<JobSlice> slices;

  bool scaling_flat() const;
  bool field() const { return structure == PIC_TOP || structure == PIC_BOTTOM; }
  bool bottom() const { return structure == PIC_BOTTOM; }
  bool mbaff() const { return structure == PIC_MBAFF; }
};

std::string describe_job(const PictureJob& job);

}  // namespace hv
