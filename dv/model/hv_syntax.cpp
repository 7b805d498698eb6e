#include "hv_syntax.h"

#include <algorithm>
#include <cstring>

#include "hv_tables.h"

namespace hv {

std::vector<NalUnit> split_annexb(const uint8_t* d, size_t n, uint64_t base) {
  std::vector<NalUnit> out;
  auto find_start_code = [&](size_t from) -> size_t {
    for (size_t k = from; k + 2 < n; ++k)
      if (d[k] == 0 && d[k + 1] == 0 && d[k + 2] == 1) return k;
    return n;
  };
  size_t start_code = find_start_code(0);
  while (start_code < n) {
    size_t i = start_code + 3;
    size_t next = find_start_code(i);

    // trailing zero bytes belong to the byte stream
    size_t end = next;
    while (end > i && d[end - 1] == 0) --end;
    if (end > i) {
      NalUnit nal;
      nal.addr = base + i;
      nal.size = (uint32_t)(end - i);
      nal.forbidden_zero_bit = d[i] >> 7;
      nal.nal_ref_idc = (d[i] >> 5) & 3;
      nal.nal_unit_type = d[i] & 31;
      nal.header_bytes = (nal.nal_unit_type == 14 || nal.nal_unit_type == 20 || nal.nal_unit_type == 21) ? 4 : 1;
      out.push_back(nal);
    }
    start_code = next;
  }
  return out;
}

void ScalingMatrix::set_flat() {
  memset(l4, 16, sizeof(l4));
  memset(l8, 16, sizeof(l8));
}

// clause 7.3.2.1.1.1
static void parse_scaling_list(BitReader& br, uint8_t* list, int size, bool& use_default) {
  int last = 8, next = 8;
  use_default = false;
  for (int j = 0; j < size; ++j) {
    if (next != 0) {
      int delta = br.se();
      next = (last + delta + 256) % 256;
      use_default = (j == 0 && next == 0);
    }
    list[j] = (uint8_t)(next == 0 ? last : next);
    last = list[j];
  }
}

static const uint8_t* default_list(int i) {
  if (i < 6) return i < 3 ? kDefault4x4Intra : kDefault4x4Inter;
  return ((i - 6) % 2 == 0) ? kDefault8x8Intra : kDefault8x8Inter;
}

// lists 0 to 5 are 4x4, 6 to 11 are 8x8
static uint8_t* list_ptr(ScalingMatrix& m, int i) { return i < 6 ? m.l4[i] : m.l8[i - 6]; }
static const uint8_t* list_ptr(const ScalingMatrix& m, int i) { return i < 6 ? m.l4[i] : m.l8[i - 6]; }

// Without seq the list falls back by rule A, with it by rule B.
static void resolve_list(ScalingMatrix& m, int i, bool present, bool use_def, const uint8_t* raw,
                         const ScalingMatrix* seq) {
  int size = i < 6 ? 16 : 64;
  uint8_t* dst = list_ptr(m, i);
  if (present) {
    if (use_def)
      memcpy(dst, default_list(i), size);
    else
      memcpy(dst, raw, size);
    return;
  }

  // fall-back
  bool first = (i == 0 || i == 3 || i == 6 || i == 7);
  if (first) {
    if (seq)
      memcpy(dst, list_ptr(*seq, i), size);
    else
      memcpy(dst, default_list(i), size);
  } else {
    int prev = i < 6 ? i - 1 : i - 2;
    memcpy(dst, list_ptr(m, prev), size);
  }
}

int Sps::dpb_frames() const {
  // MaxDpbMbs of table A-1, level 1b as level_idc 11 with constraint_set3_flag
  int max_dpb_mbs;
  switch (level_idc) {
    case 9: case 10: max_dpb_mbs = 396; break;
    case 11: max_dpb_mbs = (constraint_set_flags & 0x10) && (profile_idc == 66 || profile_idc == 77 || profile_idc == 88) ? 396 : 900; break;
    case 12: case 13: case 20: max_dpb_mbs = 2376; break;
    case 21: max_dpb_mbs = 4752; break;
    case 22: case 30: max_dpb_mbs = 8100; break;
    case 31: max_dpb_mbs = 18000; break;
    case 32: max_dpb_mbs = 20480; break;
    case 40: case 41: max_dpb_mbs = 32768; break;
    case 42: max_dpb_mbs = 34816; break;
    case 50: max_dpb_mbs = 110400; break;
    case 51: case 52: max_dpb_mbs = 184320; break;
    default: max_dpb_mbs = 696320; break;
  }
  int n = max_dpb_mbs / (PicWidthInMbs() * FrameHeightInMbs());
  n = std::min(std::max(n, 1), 16);
  if (vui_parameters_present_flag && vui.bitstream_restriction_flag && vui.max_dec_frame_buffering >= 0)
    n = std::max(1, std::min(vui.max_dec_frame_buffering, 16));
  n = std::max(n, max_num_ref_frames);
  return std::min(n, 16);
}

static void parse_hrd(BitReader& br, HrdParams& h) {
  h.cpb_cnt_minus1 = br.ue();
  h.bit_rate_scale = br.u(4);
  h.cpb_size_scale = br.u(4);
  int n = std::min(h.cpb_cnt_minus1, 31) + 1;
  h.bit_rate_value_minus1.resize(n);
  h.cpb_size_value_minus1.resize(n);
  h.cbr_flag.resize(n);
  for (int i = 0; i < n; ++i) {
    h.bit_rate_value_minus1[i] = br.ue();
    h.cpb_size_value_minus1[i] = br.ue();
    h.cbr_flag[i] = br.u1();
  }
  h.initial_cpb_removal_delay_length_minus1 = br.u(5);
  h.cpb_removal_delay_length_minus1 = br.u(5);
  h.dpb_output_delay_length_minus1 = br.u(5);
  h.time_offset_length = br.u(5);
}

static void parse_vui(BitReader& br, Vui& v) {
  v.aspect_ratio_info_present_flag = br.u1();
  if (v.aspect_ratio_info_present_flag) {
    v.aspect_ratio_idc = br.u(8);
    if (v.aspect_ratio_idc == 255) {
      v.sar_width = br.u(16);
      v.sar_height = br.u(16);
    }
  }
  v.overscan_info_present_flag = br.u1();
  if (v.overscan_info_present_flag) v.overscan_appropriate_flag = br.u1();
  v.video_signal_type_present_flag = br.u1();
  if (v.video_signal_type_present_flag) {
    v.video_format = br.u(3);
    v.video_full_range_flag = br.u1();
    v.colour_description_present_flag = br.u1();
    if (v.colour_description_present_flag) {
      v.colour_primaries = br.u(8);
      v.transfer_characteristics = br.u(8);
      v.matrix_coefficients = br.u(8);
    }
  }
  v.chroma_loc_info_present_flag = br.u1();
  if (v.chroma_loc_info_present_flag) {
    v.chroma_sample_loc_type_top_field = br.ue();
    v.chroma_sample_loc_type_bottom_field = br.ue();
  }
  v.timing_info_present_flag = br.u1();
  if (v.timing_info_present_flag) {
    v.num_units_in_tick = br.u(32);
    v.time_scale = br.u(32);
    v.fixed_frame_rate_flag = br.u1();
  }
  v.nal_hrd_parameters_present_flag = br.u1();
  if (v.nal_hrd_parameters_present_flag) parse_hrd(br, v.nal_hrd);
  v.vcl_hrd_parameters_present_flag = br.u1();
  if (v.vcl_hrd_parameters_present_flag) parse_hrd(br, v.vcl_hrd);
  if (v.nal_hrd_parameters_present_flag || v.vcl_hrd_parameters_present_flag) v.low_delay_hrd_flag = br.u1();
  v.pic_struct_present_flag = br.u1();
  v.bitstream_restriction_flag = br.u1();
  if (v.bitstream_restriction_flag) {
    v.motion_vectors_over_pic_boundaries_flag = br.u1();
    v.max_bytes_per_pic_denom = br.ue();
    v.max_bits_per_mb_denom = br.ue();
    v.log2_max_mv_length_horizontal = br.ue();
    v.log2_max_mv_length_vertical = br.ue();
    v.max_num_reorder_frames = br.ue();
    v.max_dec_frame_buffering = br.ue();
  }
}

bool parse_sps(BitReader& br, Sps& s, std::string& err) {
  s = Sps();
  s.profile_idc = br.u(8);
  s.constraint_set_flags = br.u(6);
  br.u(2);  // reserved_zero_2bits
  s.level_idc = br.u(8);
  s.seq_parameter_set_id = br.ue();
  if (s.seq_parameter_set_id > 31) {
    err = "sps id out of range";
    return false;
  }

  // high profiles
  int p = s.profile_idc;
  if (p == 100 || p == 110 || p == 122 || p == 244 || p == 44 || p == 83 || p == 86 || p == 118 || p == 128 ||
      p == 138 || p == 139 || p == 134 || p == 135) {
    s.chroma_format_idc = br.ue();
    if (s.chroma_format_idc > 3) {
      err = "chroma_format_idc out of range";
      return false;
    }
    if (s.chroma_format_idc == 3) s.separate_colour_plane_flag = br.u1();
    s.bit_depth_luma_minus8 = br.ue();
    s.bit_depth_chroma_minus8 = br.ue();
    if (s.bit_depth_luma_minus8 > 6 || s.bit_depth_chroma_minus8 > 6) {
      err = "bit depth out of range";
      return false;
    }
    s.qpprime_y_zero_transform_bypass_flag = br.u1();
    s.seq_scaling_matrix_present_flag = br.u1();
  }

  // scaling lists
  s.scaling.set_flat();
  if (s.seq_scaling_matrix_present_flag) {
    int n = s.chroma_format_idc != 3 ? 8 : 12;
    uint8_t raw[64];
    ScalingMatrix m;
    m.set_flat();
    for (int i = 0; i < 12; ++i) {
      bool present = false, use_def = false;
      if (i < n) {
        present = br.u1();
        s.seq_scaling_list_present_flag[i] = present;
        if (present) parse_scaling_list(br, raw, i < 6 ? 16 : 64, use_def);
      }
      resolve_list(m, i, present, use_def, raw, nullptr);
    }
    s.scaling = m;
  }

  // frame numbers and picture order
  s.log2_max_frame_num_minus4 = br.ue();
  if (s.log2_max_frame_num_minus4 > 12) {
    err = "log2_max_frame_num_minus4 out of range";
    return false;
  }
  s.pic_order_cnt_type = br.ue();
  if (s.pic_order_cnt_type > 2) {
    err = "pic_order_cnt_type out of range";
    return false;
  }
  if (s.pic_order_cnt_type == 0) {
    s.log2_max_pic_order_cnt_lsb_minus4 = br.ue();
    if (s.log2_max_pic_order_cnt_lsb_minus4 > 12) {
      err = "log2_max_pic_order_cnt_lsb_minus4 out of range";
      return false;
    }
  } else if (s.pic_order_cnt_type == 1) {
    s.delta_pic_order_always_zero_flag = br.u1();
    s.offset_for_non_ref_pic = br.se();
    s.offset_for_top_to_bottom_field = br.se();
    s.num_ref_frames_in_pic_order_cnt_cycle = br.ue();
    if (s.num_ref_frames_in_pic_order_cnt_cycle > 255) {
      err = "num_ref_frames_in_pic_order_cnt_cycle out of range";
      return false;
    }
    for (int i = 0; i < s.num_ref_frames_in_pic_order_cnt_cycle; ++i) s.offset_for_ref_frame.push_back(br.se());
  }

  // references, size and cropping
  s.max_num_ref_frames = br.ue();
  if (s.max_num_ref_frames > 16) {
    err = "max_num_ref_frames out of range";
    return false;
  }
  s.gaps_in_frame_num_value_allowed_flag = br.u1();
  s.pic_width_in_mbs_minus1 = br.ue();
  s.pic_height_in_map_units_minus1 = br.ue();
  if (s.pic_width_in_mbs_minus1 > 511 || s.pic_height_in_map_units_minus1 > 511) {
    err = "picture size out of range";
    return false;
  }
  s.frame_mbs_only_flag = br.u1();
  if (!s.frame_mbs_only_flag) s.mb_adaptive_frame_field_flag = br.u1();
  s.direct_8x8_inference_flag = br.u1();
  s.frame_cropping_flag = br.u1();
  if (s.frame_cropping_flag) {
    s.frame_crop_left_offset = br.ue();
    s.frame_crop_right_offset = br.ue();
    s.frame_crop_top_offset = br.ue();
    s.frame_crop_bottom_offset = br.ue();
    if (s.crop_width() <= 0 || s.crop_height() <= 0) {
      err = "cropping exceeds the picture";
      return false;
    }
  }

  s.vui_parameters_present_flag = br.u1();
  if (s.vui_parameters_present_flag) parse_vui(br, s.vui);
  if (br.overrun()) {
    // Accept a VUI that is cut short and keep the fields before it, as
    // common decoders do.
    if (!s.vui_parameters_present_flag) {
      err = "sps truncated";
      return false;
    }
  }
  s.valid = true;
  return true;
}

bool parse_pps(BitReader& br, const Sps* sps_table, Pps& p, std::string& err) {
  p = Pps();
  p.pic_parameter_set_id = br.ue();
  p.seq_parameter_set_id = br.ue();
  if (p.pic_parameter_set_id > 255 || p.seq_parameter_set_id > 31) {
    err = "pps/sps id out of range";
    return false;
  }
  const Sps& sps = sps_table[p.seq_parameter_set_id];
  p.entropy_coding_mode_flag = br.u1();
  p.bottom_field_pic_order_in_frame_present_flag = br.u1();
  p.num_slice_groups_minus1 = br.ue();
  if (p.num_slice_groups_minus1 > 7) {
    err = "num_slice_groups_minus1 out of range";
    return false;
  }

  // slice groups
  if (p.num_slice_groups_minus1 > 0) {
    p.slice_group_map_type = br.ue();
    if (p.slice_group_map_type > 6) {
      err = "slice_group_map_type out of range";
      return false;
    }
    if (p.slice_group_map_type == 0) {
      for (int i = 0; i <= p.num_slice_groups_minus1; ++i) p.run_length_minus1.push_back(br.ue());
    } else if (p.slice_group_map_type == 2) {
      for (int i = 0; i < p.num_slice_groups_minus1; ++i) {
        p.top_left.push_back(br.ue());
        p.bottom_right.push_back(br.ue());
      }
    } else if (p.slice_group_map_type >= 3 && p.slice_group_map_type <= 5) {
      p.slice_group_change_direction_flag = br.u1();
      p.slice_group_change_rate_minus1 = br.ue();
    } else if (p.slice_group_map_type == 6) {
      p.pic_size_in_map_units_minus1 = br.ue();
      int bits = 0;
      while ((1 << bits) < p.num_slice_groups_minus1 + 1) ++bits;
      // the bound keeps a damaged PPS from allocating without limit
      for (int i = 0; i <= p.pic_size_in_map_units_minus1 && i < (1 << 18); ++i) p.slice_group_id.push_back(br.u(bits));
    }
  }

  p.num_ref_idx_l0_default_active_minus1 = br.ue();
  p.num_ref_idx_l1_default_active_minus1 = br.ue();
  if (p.num_ref_idx_l0_default_active_minus1 > 31 || p.num_ref_idx_l1_default_active_minus1 > 31) {
    err = "num_ref_idx default out of range";
    return false;
  }
  p.weighted_pred_flag = br.u1();
  p.weighted_bipred_idc = br.u(2);
  p.pic_init_qp_minus26 = br.se();
  p.pic_init_qs_minus26 = br.se();
  p.chroma_qp_index_offset = br.se();
  if (p.chroma_qp_index_offset < -12 || p.chroma_qp_index_offset > 12) {
    err = "chroma_qp_index_offset out of range";
    return false;
  }
  p.deblocking_filter_control_present_flag = br.u1();
  p.constrained_intra_pred_flag = br.u1();
  p.redundant_pic_cnt_present_flag = br.u1();
  p.second_chroma_qp_index_offset = p.chroma_qp_index_offset;

  // high profile extension
  if (br.more_rbsp_data()) {
    p.transform_8x8_mode_flag = br.u1();
    p.pic_scaling_matrix_present_flag = br.u1();
    if (p.pic_scaling_matrix_present_flag) {
      int cfi = sps.valid ? sps.chroma_format_idc : 1;
      int n = 6 + ((cfi != 3) ? 2 : 6) * (p.transform_8x8_mode_flag ? 1 : 0);
      for (int i = 0; i < n; ++i) {
        p.pic_scaling_list_present_flag[i] = br.u1();
        if (p.pic_scaling_list_present_flag[i]) {
          if (i < 6)
            parse_scaling_list(br, p.raw_l4[i], 16, p.use_default[i]);
          else
            parse_scaling_list(br, p.raw_l8[i - 6], 64, p.use_default[i]);
        }
      }
    }
    p.second_chroma_qp_index_offset = br.se();
    if (p.second_chroma_qp_index_offset < -12 || p.second_chroma_qp_index_offset > 12) {
      err = "second_chroma_qp_index_offset out of range";
      return false;
    }
  }

  if (br.overrun()) {
    err = "pps truncated";
    return false;
  }
  p.valid = true;
  return true;
}

ScalingMatrix resolve_pic_scaling(const Sps& sps, const Pps& pps) {
  if (!pps.pic_scaling_matrix_present_flag) return sps.scaling;
  ScalingMatrix m;
  m.set_flat();
  const ScalingMatrix* seq = sps.seq_scaling_matrix_present_flag ? &sps.scaling : nullptr;
  for (int i = 0; i < 12; ++i) {
    const uint8_t* raw = i < 6 ? pps.raw_l4[i] : pps.raw_l8[i - 6];
    resolve_list(m, i, pps.pic_scaling_list_present_flag[i], pps.use_default[i], raw, seq);
  }
  return m;
}

static bool parse_pred_weight_table(BitReader& br, const Sps& sps, SliceHeader& sh) {
  sh.has_pred_weight_table = true;
  sh.luma_log2_weight_denom = br.ue();
  if (sh.luma_log2_weight_denom > 7) return false;
  if (sps.ChromaArrayType() != 0) {
    sh.chroma_log2_weight_denom = br.ue();
    if (sh.chroma_log2_weight_denom > 7) return false;
  }
  int lists = sh.slice_type == 1 ? 2 : 1;
  for (int l = 0; l < lists; ++l) {
    int n = (l == 0 ? sh.num_ref_idx_l0_active_minus1 : sh.num_ref_idx_l1_active_minus1) + 1;
    for (int i = 0; i < n; ++i) {
      PredWeight& w = sh.weights[l][i];
      w.luma_weight = 1 << sh.luma_log2_weight_denom;
      w.luma_offset = 0;
      w.chroma_weight[0] = w.chroma_weight[1] = 1 << sh.chroma_log2_weight_denom;
      w.chroma_offset[0] = w.chroma_offset[1] = 0;
      w.luma_weight_flag = br.u1();
      if (w.luma_weight_flag) {
        w.luma_weight = br.se();
        w.luma_offset = br.se();
        if (w.luma_weight < -128 || w.luma_weight > 127 || w.luma_offset < -128 || w.luma_offset > 127)
          return false;
      }
      if (sps.ChromaArrayType() != 0) {
        w.chroma_weight_flag = br.u1();
        if (w.chroma_weight_flag) {
          for (int j = 0; j < 2; ++j) {
            w.chroma_weight[j] = br.se();
            w.chroma_offset[j] = br.se();
            if (w.chroma_weight[j] < -128 || w.chroma_weight[j] > 127 || w.chroma_offset[j] < -128 ||
                w.chroma_offset[j] > 127)
              return false;
          }
        }
      }
    }
  }
  return true;
}

bool parse_slice_header(BitReader& br, const NalUnit& nal, const Sps* sps_table, const Pps* pps_table,
                        SliceHeader& sh, std::string& err) {
  sh = SliceHeader();
  sh.nal_ref_idc = nal.nal_ref_idc;
  sh.nal_unit_type = nal.nal_unit_type;
  sh.nal_addr = nal.addr;
  sh.nal_end = nal.addr + nal.size;
  sh.first_mb_in_slice = br.ue();
  sh.slice_type_raw = br.ue();
  if (sh.slice_type_raw > 9) {
    err = "slice_type out of range";
    return false;
  }
  sh.slice_type = sh.slice_type_raw % 5;
  sh.pic_parameter_set_id = br.ue();
  if (sh.pic_parameter_set_id > 255 || !pps_table[sh.pic_parameter_set_id].valid) {
    err = "slice refers to a missing pps";
    return false;
  }
  const Pps& pps = pps_table[sh.pic_parameter_set_id];
  const Sps& sps = sps_table[pps.seq_parameter_set_id];
  if (!sps.valid) {
    err = "slice refers to a missing sps";
    return false;
  }

  if (sps.separate_colour_plane_flag) sh.colour_plane_id = br.u(2);
  sh.frame_num = br.u(sps.log2_max_frame_num_minus4 + 4);
  if (!sps.frame_mbs_only_flag) {
    sh.field_pic_flag = br.u1();
    if (sh.field_pic_flag) sh.bottom_field_flag = br.u1();
  }
  sh.MbaffFrameFlag = sps.mb_adaptive_frame_field_flag && !sh.field_pic_flag;
  if (sh.idr()) {
    sh.idr_pic_id = br.ue();
    if (sh.idr_pic_id > 65535) {
      err = "idr_pic_id out of range";
      return false;
    }
  }

  // picture order
  if (sps.pic_order_cnt_type == 0) {
    sh.pic_order_cnt_lsb = br.u(sps.log2_max_pic_order_cnt_lsb_minus4 + 4);
    if (pps.bottom_field_pic_order_in_frame_present_flag && !sh.field_pic_flag) sh.delta_pic_order_cnt_bottom = br.se();
  }
  if (sps.pic_order_cnt_type == 1 && !sps.delta_pic_order_always_zero_flag) {
    sh.delta_pic_order_cnt[0] = br.se();
    if (pps.bottom_field_pic_order_in_frame_present_flag && !sh.field_pic_flag) sh.delta_pic_order_cnt[1] = br.se();
  }
  if (pps.redundant_pic_cnt_present_flag) {
    sh.redundant_pic_cnt = br.ue();
    if (sh.redundant_pic_cnt > 127) {
      err = "redundant_pic_cnt out of range";
      return false;
    }
  }

  // active references
  if (sh.slice_type == 1) sh.direct_spatial_mv_pred_flag = br.u1();
  sh.num_ref_idx_l0_active_minus1 = pps.num_ref_idx_l0_default_active_minus1;
  sh.num_ref_idx_l1_active_minus1 = pps.num_ref_idx_l1_default_active_minus1;
  if (sh.slice_type == 0 || sh.slice_type == 3 || sh.slice_type == 1) {
    sh.num_ref_idx_active_override_flag = br.u1();
    if (sh.num_ref_idx_active_override_flag) {
      sh.num_ref_idx_l0_active_minus1 = br.ue();
      if (sh.slice_type == 1) sh.num_ref_idx_l1_active_minus1 = br.ue();
    }
  }
  int max_ref = sh.field_pic_flag ? 31 : 15;
  if (sh.slice_type != 2 && sh.slice_type != 4) {
    if (sh.num_ref_idx_l0_active_minus1 > max_ref || (sh.slice_type == 1 && sh.num_ref_idx_l1_active_minus1 > max_ref)) {
      err = "num_ref_idx_active out of range";
      return false;
    }
  }
  if (nal.nal_unit_type == 20 || nal.nal_unit_type == 21) {
    err = "MVC slices are not supported";
    return false;
  }

  // ref_pic_list_modification()
  if (sh.slice_type != 2 && sh.slice_type != 4) {
    for (int l = 0; l < (sh.slice_type == 1 ? 2 : 1); ++l) {
      sh.ref_pic_list_modification_flag[l] = br.u1();
      if (sh.ref_pic_list_modification_flag[l]) {
        // the guard stops a damaged header from looping
        for (int guard = 0;; ++guard) {
          RefPicListModOp op;
          op.modification_of_pic_nums_idc = br.ue();
          if (op.modification_of_pic_nums_idc > 3 || guard > 64 || br.overrun()) {
            err = "ref_pic_list_modification malformed";
            return false;
          }
          if (op.modification_of_pic_nums_idc == 3) break;
          if (op.modification_of_pic_nums_idc < 2)
            op.abs_diff_pic_num_minus1 = br.ue();
          else
            op.long_term_pic_num = br.ue();
          sh.ref_pic_list_modification[l].push_back(op);
        }
      }
    }
  }

  if ((pps.weighted_pred_flag && (sh.slice_type == 0 || sh.slice_type == 3)) ||
      (pps.weighted_bipred_idc == 1 && sh.slice_type == 1)) {
    if (!parse_pred_weight_table(br, sps, sh)) {
      err = "pred_weight_table out of range";
      return false;
    }
  }

  // dec_ref_pic_marking()
  if (nal.nal_ref_idc != 0) {
    if (sh.idr()) {
      sh.no_output_of_prior_pics_flag = br.u1();
      sh.long_term_reference_flag = br.u1();
    } else {
      sh.adaptive_ref_pic_marking_mode_flag = br.u1();
      if (sh.adaptive_ref_pic_marking_mode_flag) {
        for (int guard = 0;; ++guard) {
          MmcoOp op;
          op.memory_management_control_operation = br.ue();
          int m = op.memory_management_control_operation;
          if (m > 6 || guard > 66 || br.overrun()) {
            err = "dec_ref_pic_marking malformed";
            return false;
          }
          if (m == 0) break;
          if (m == 1 || m == 3) op.difference_of_pic_nums_minus1 = br.ue();
          if (m == 2) op.long_term_pic_num = br.ue();
          if (m == 3 || m == 6) op.long_term_frame_idx = br.ue();
          if (m == 4) op.max_long_term_frame_idx_plus1 = br.ue();
          sh.mmco.push_back(op);
        }
      }
    }
  }

  // qp and loop filter
  if (pps.entropy_coding_mode_flag && sh.slice_type != 2 && sh.slice_type != 4) {
    sh.cabac_init_idc = br.ue();
    if (sh.cabac_init_idc > 2) {
      err = "cabac_init_idc out of range";
      return false;
    }
  }
  sh.slice_qp_delta = br.se();
  sh.SliceQPY = 26 + pps.pic_init_qp_minus26 + sh.slice_qp_delta;
  int qp_bd_offset = 6 * sps.bit_depth_luma_minus8;
  if (sh.SliceQPY < -qp_bd_offset || sh.SliceQPY > 51) {
    err = "SliceQPY out of range";
    return false;
  }
  if (sh.slice_type == 3 || sh.slice_type == 4) {
    if (sh.slice_type == 3) sh.sp_for_switch_flag = br.u1();
    sh.slice_qs_delta = br.se();
  }
  if (pps.deblocking_filter_control_present_flag) {
    sh.disable_deblocking_filter_idc = br.ue();
    if (sh.disable_deblocking_filter_idc > 2) {
      err = "disable_deblocking_filter_idc out of range";
      return false;
    }
    if (sh.disable_deblocking_filter_idc != 1) {
      sh.slice_alpha_c0_offset_div2 = br.se();
      sh.slice_beta_offset_div2 = br.se();
      if (sh.slice_alpha_c0_offset_div2 < -6 || sh.slice_alpha_c0_offset_div2 > 6 || sh.slice_beta_offset_div2 < -6 ||
          sh.slice_beta_offset_div2 > 6) {
        err = "deblocking offsets out of range";
        return false;
      }
    }
  }

  if (pps.num_slice_groups_minus1 > 0 && pps.slice_group_map_type >= 3 && pps.slice_group_map_type <= 5) {
    int pic_size_in_map_units = sps.PicWidthInMbs() * (sps.pic_height_in_map_units_minus1 + 1);
    int rate = pps.slice_group_change_rate_minus1 + 1;
    int v = pic_size_in_map_units / rate + 1;
    if (pic_size_in_map_units % rate) v += 1;
    int bits = 0;
    while ((1 << bits) < v) ++bits;
    sh.slice_group_change_cycle = br.u(bits);
  }

  if (br.error()) {
    err = "slice header truncated or malformed";
    return false;
  }
  int pic_size_in_mbs = sps.PicWidthInMbs() * sps.FrameHeightInMbs() / (sh.field_pic_flag ? 2 : 1);
  if (sh.first_mb_in_slice * (1 + (sh.MbaffFrameFlag ? 1 : 0)) >= pic_size_in_mbs) {
    err = "first_mb_in_slice out of range";
    return false;
  }

  sh.data_addr = br.pos_byte();
  sh.data_bit = br.pos_bit();
  sh.data_zeros_before = br.zeros_before();
  return true;
}

}  // namespace hv
