#pragma once
#include <cstdint>
#include <string>
#include <vector>

#include "hv_bitreader.h"

namespace hv {

// addr is the address of the NAL header byte. size counts the header and
// excludes the trailing zero bytes of the byte stream.
struct NalUnit {
  uint64_t addr = 0;
  uint32_t size = 0;
  int forbidden_zero_bit = 0;
  int nal_ref_idc = 0;
  int nal_unit_type = 0;
  uint32_t header_bytes = 1;  // 4 for nal_unit_type 14, 20 and 21
};

// Annex B byte stream with data[0] at address base
std::vector<NalUnit> split_annexb(const uint8_t* data, size_t size, uint64_t base = 0);

// Lists are in zig-zag order with the fall-back rules applied. The 8x8
// lists are Intra Y, Inter Y, Intra Cb, Inter Cb, Intra Cr, Inter Cr.
struct ScalingMatrix {
  uint8_t l4[6][16];
  uint8_t l8[6][64];
  void set_flat();
};

struct HrdParams {
  int cpb_cnt_minus1 = 0, bit_rate_scale = 0, cpb_size_scale = 0;
  std::vector<uint32_t> bit_rate_value_minus1, cpb_size_value_minus1;
  std::vector<uint8_t> cbr_flag;
  int initial_cpb_removal_delay_length_minus1 = 23, cpb_removal_delay_length_minus1 = 23;
  int dpb_output_delay_length_minus1 = 23, time_offset_length = 24;
};

struct Vui {
  bool aspect_ratio_info_present_flag = false;
  int aspect_ratio_idc = 0, sar_width = 0, sar_height = 0;
  bool overscan_info_present_flag = false, overscan_appropriate_flag = false;
  bool video_signal_type_present_flag = false;
  int video_format = 5;
  bool video_full_range_flag = false, colour_description_present_flag = false;
  int colour_primaries = 2, transfer_characteristics = 2, matrix_coefficients = 2;
  bool chroma_loc_info_present_flag = false;
  int chroma_sample_loc_type_top_field = 0, chroma_sample_loc_type_bottom_field = 0;
  bool timing_info_present_flag = false;
  uint32_t num_units_in_tick = 0, time_scale = 0;
  bool fixed_frame_rate_flag = false;
  bool nal_hrd_parameters_present_flag = false, vcl_hrd_parameters_present_flag = false;
  HrdParams nal_hrd, vcl_hrd;
  bool low_delay_hrd_flag = false, pic_struct_present_flag = false;
  bool bitstream_restriction_flag = false;
  bool motion_vectors_over_pic_boundaries_flag = true;
  int max_bytes_per_pic_denom = 2, max_bits_per_mb_denom = 1;
  int log2_max_mv_length_horizontal = 16, log2_max_mv_length_vertical = 16;
  int max_num_reorder_frames = -1, max_dec_frame_buffering = -1;
};

struct Sps {
  bool valid = false;
  int profile_idc = 0;
  int constraint_set_flags = 0;  // constraint_set0_flag in bit 5
  int level_idc = 0;
  int seq_parameter_set_id = 0;
  int chroma_format_idc = 1;
  bool separate_colour_plane_flag = false;
  int bit_depth_luma_minus8 = 0, bit_depth_chroma_minus8 = 0;
  bool qpprime_y_zero_transform_bypass_flag = false;
  bool seq_scaling_matrix_present_flag = false;
  bool seq_scaling_list_present_flag[12] = {};
  ScalingMatrix scaling;  // fall-back rule A, flat when absent
  int log2_max_frame_num_minus4 = 0;
  int pic_order_cnt_type = 0;
  int log2_max_pic_order_cnt_lsb_minus4 = 0;
  bool delta_pic_order_always_zero_flag = false;
  int offset_for_non_ref_pic = 0, offset_for_top_to_bottom_field = 0;
  int num_ref_frames_in_pic_order_cnt_cycle = 0;
  std::vector<int> offset_for_ref_frame;
  int max_num_ref_frames = 0;
  bool gaps_in_frame_num_value_allowed_flag = false;
  int pic_width_in_mbs_minus1 = 0, pic_height_in_map_units_minus1 = 0;
  bool frame_mbs_only_flag = true, mb_adaptive_frame_field_flag = false;
  bool direct_8x8_inference_flag = false;
  bool frame_cropping_flag = false;
  int frame_crop_left_offset = 0, frame_crop_right_offset = 0;
  int frame_crop_top_offset = 0, frame_crop_bottom_offset = 0;
  bool vui_parameters_present_flag = false;
  Vui vui;

  // derived
  int ChromaArrayType() const { return separate_colour_plane_flag ? 0 : chroma_format_idc; }
  int SubWidthC() const { return (chroma_format_idc == 1 || chroma_format_idc == 2) ? 2 : 1; }
  int SubHeightC() const { return chroma_format_idc == 1 ? 2 : 1; }
  int MaxFrameNum() const { return 1 << (log2_max_frame_num_minus4 + 4); }
  int MaxPicOrderCntLsb() const { return 1 << (log2_max_pic_order_cnt_lsb_minus4 + 4); }
  int PicWidthInMbs() const { return pic_width_in_mbs_minus1 + 1; }
  int FrameHeightInMbs() const {
    return (2 - (frame_mbs_only_flag ? 1 : 0)) * (pic_height_in_map_units_minus1 + 1);
  }
  // crop window in frame luma samples, clause 7.4.2.1.1
  int CropUnitX() const { return ChromaArrayType() == 0 ? 1 : SubWidthC(); }
  int CropUnitY() const {
    return (ChromaArrayType() == 0 ? 1 : SubHeightC()) * (2 - (frame_mbs_only_flag ? 1 : 0));
  }
  int crop_x() const { return frame_cropping_flag ? CropUnitX() * frame_crop_left_offset : 0; }
  int crop_y() const { return frame_cropping_flag ? CropUnitY() * frame_crop_top_offset : 0; }
  int crop_width() const {
    return PicWidthInMbs() * 16 -
           (frame_cropping_flag ? CropUnitX() * (frame_crop_left_offset + frame_crop_right_offset) : 0);
  }
  int crop_height() const {
    return FrameHeightInMbs() * 16 -
           (frame_cropping_flag ? CropUnitY() * (frame_crop_top_offset + frame_crop_bottom_offset) : 0);
  }
  // frames, from MaxDpbMbs of table A-1 or max_dec_frame_buffering
  int dpb_frames() const;
};

struct Pps {
  bool valid = false;
  int pic_parameter_set_id = 0, seq_parameter_set_id = 0;
  bool entropy_coding_mode_flag = false;
  bool bottom_field_pic_order_in_frame_present_flag = false;
  int num_slice_groups_minus1 = 0;
  int slice_group_map_type = 0;
  std::vector<int> run_length_minus1, top_left, bottom_right;
  bool slice_group_change_direction_flag = false;
  int slice_group_change_rate_minus1 = 0;
  int pic_size_in_map_units_minus1 = 0;
  std::vector<int> slice_group_id;
  int num_ref_idx_l0_default_active_minus1 = 0, num_ref_idx_l1_default_active_minus1 = 0;
  bool weighted_pred_flag = false;
  int weighted_bipred_idc = 0;
  int pic_init_qp_minus26 = 0, pic_init_qs_minus26 = 0;
  int chroma_qp_index_offset = 0;
  bool deblocking_filter_control_present_flag = false;
  bool constrained_intra_pred_flag = false;
  bool redundant_pic_cnt_present_flag = false;
  bool transform_8x8_mode_flag = false;
  bool pic_scaling_matrix_present_flag = false;
  bool pic_scaling_list_present_flag[12] = {};
  bool use_default[12] = {};  // useDefaultScalingMatrixFlag
  uint8_t raw_l4[6][16] = {};
  uint8_t raw_l8[6][64] = {};
  int second_chroma_qp_index_offset = 0;
};

// Fall-back rule B applies when the SPS carries matrices, rule A otherwise
// (clause 7.4.2.2).
ScalingMatrix resolve_pic_scaling(const Sps& sps, const Pps& pps);

struct RefPicListModOp {
  int modification_of_pic_nums_idc = 3;
  int abs_diff_pic_num_minus1 = 0;
  int long_term_pic_num = 0;
};

struct MmcoOp {
  int memory_management_control_operation = 0;
  int difference_of_pic_nums_minus1 = 0;
  int long_term_pic_num = 0;
  int long_term_frame_idx = 0;
  int max_long_term_frame_idx_plus1 = 0;
};

struct PredWeight {
  int luma_weight = 1, luma_offset = 0;
  bool luma_weight_flag = false, chroma_weight_flag = false;
  int chroma_weight[2] = {1, 1}, chroma_offset[2] = {0, 0};
};

struct SliceHeader {
  int nal_ref_idc = 0, nal_unit_type = 0;
  bool idr() const { return nal_unit_type == 5; }
  int first_mb_in_slice = 0;
  int slice_type_raw = 0;
  int slice_type = 0;  // slice_type % 5
  int pic_parameter_set_id = 0;
  int colour_plane_id = 0;
  int frame_num = 0;
  bool field_pic_flag = false, bottom_field_flag = false;
  int idr_pic_id = 0;
  int pic_order_cnt_lsb = 0;
  int delta_pic_order_cnt_bottom = 0;
  int delta_pic_order_cnt[2] = {0, 0};
  int redundant_pic_cnt = 0;
  bool direct_spatial_mv_pred_flag = false;
  bool num_ref_idx_active_override_flag = false;
  int num_ref_idx_l0_active_minus1 = 0, num_ref_idx_l1_active_minus1 = 0;
  bool ref_pic_list_modification_flag[2] = {false, false};
  std::vector<RefPicListModOp> ref_pic_list_modification[2];
  int luma_log2_weight_denom = 0, chroma_log2_weight_denom = 0;
  PredWeight weights[2][32];
  bool has_pred_weight_table = false;
  bool no_output_of_prior_pics_flag = false, long_term_reference_flag = false;
  bool adaptive_ref_pic_marking_mode_flag = false;
  std::vector<MmcoOp> mmco;
  int cabac_init_idc = 0;
  int slice_qp_delta = 0;
  bool sp_for_switch_flag = false;
  int slice_qs_delta = 0;
  int disable_deblocking_filter_idc = 0;
  int slice_alpha_c0_offset_div2 = 0, slice_beta_offset_div2 = 0;
  int slice_group_change_cycle = 0;

  // derived
  bool MbaffFrameFlag = false;
  int SliceQPY = 26;
  // first bit of slice_data() as stored
  uint64_t data_addr = 0;
  int data_bit = 0;
  int data_zeros_before = 0;
  uint64_t nal_addr = 0, nal_end = 0;
  bool has_mmco5() const {
    for (auto& m : mmco)
      if (m.memory_management_control_operation == 5) return true;
    return false;
  }
};

// The parsers return false with a reason in err on a malformed unit. The
// tables hold 32 SPS and 256 PPS entries, and br starts after the NAL header.
bool parse_sps(BitReader& br, Sps& sps, std::string& err);
bool parse_pps(BitReader& br, const Sps* sps_table, Pps& pps, std::string& err);
bool parse_slice_header(BitReader& br, const NalUnit& nal, const Sps* sps_table, const Pps* pps_table,
                        SliceHeader& sh, std::string& err);

}  // namespace hv
