#include "hv_driver.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "hv_tables.h"

namespace hv {

std::string describe_job(const PictureJob& j) {
  char buf[512];
  snprintf(buf, sizeof buf,
           "pic seq=%u struct=%d %dx%d mbs=%d dpb=%d ref=%d idr=%d frame_num=%d poc=%d(%d,%d) chroma=%d cabac=%d t8x8=%d "
           "cip=%d qpoff=%d/%d crop=%d,%d %dx%d slices=%zu",
           j.seq, j.structure, j.width_mbs, j.height_mbs, j.pic_mbs, j.target_dpb, j.reference, j.idr, j.frame_num,
           j.poc, j.poc_top, j.poc_bottom, j.chroma, j.cabac, j.transform_8x8_mode, j.constrained_intra_pred,
           j.cb_qp_offset, j.cr_qp_offset, j.crop_x, j.crop_y, j.crop_width, j.crop_height, j.slices.size());
  std::string s = buf;
  for (auto& sl : j.slices) {
    snprintf(buf, sizeof buf,
             "\n  slice %d first_mb=%d type=%d qp=%d data=0x%llx.%d end=0x%llx dbk=%d a=%d b=%d nref=%d/%d", sl.slice_num,
             sl.first_mb, sl.slice_type, sl.slice_qp, (unsigned long long)sl.data_addr, sl.data_bit,
             (unsigned long long)sl.end_addr, sl.deblock_idc, sl.alpha_offset_div2, sl.beta_offset_div2,
             sl.num_ref_l0_minus1 + 1, sl.num_ref_l1_minus1 + 1);
    s += buf;
    for (int l = 0; l < 2; ++l) {
      int n = sl.slice_type == SLICE_I ? 0 : (l == 0 ? sl.num_ref_l0_minus1 + 1 : (sl.slice_type == SLICE_B ? sl.num_ref_l1_minus1 + 1 : 0));
      if (!n) continue;
      s += l ? "\n    L1:" : "\n    L0:";
      for (int i = 0; i < n; ++i) {
        const RefEntry& e = sl.ref_list[l][i];
        if (!e.valid) {
          s += " -";
          continue;
        }
        snprintf(buf, sizeof buf, " %d%s%s(poc %d)", e.dpb, e.parity == 1 ? "t" : e.parity == 2 ? "b" : "",
                 e.long_term ? "L" : "", e.poc);
        s += buf;
      }
    }
  }
  return s;
}

H264Driver::H264Driver() { fs_.resize(17); }

void H264Driver::push_nal(const MemReader& mem, const NalUnit& nal) {
  if (nal.forbidden_zero_bit) {
    log.push_back("forbidden_zero_bit set, NAL unit dropped");
    return;
  }
  BitReader br(&mem, nal.addr + nal.header_bytes, nal.addr + nal.size);
  std::string err;
  switch (nal.nal_unit_type) {
    case 1:
    case 5:
      handle_slice(mem, nal);
      break;
    case 7: {
      finish_picture();
      Sps s;
      if (parse_sps(br, s, err))
        sps_[s.seq_parameter_set_id] = s;
      else
        log.push_back("SPS: " + err);
      break;
    }
    case 8: {
      Pps p;
      if (parse_pps(br, sps_, p, err))
        pps_[p.pic_parameter_set_id] = p;
      else
        log.push_back("PPS: " + err);
      break;
    }
    // SEI, access unit delimiter and end of sequence come before the next
    // picture's first VCL NAL unit
    case 6:
    case 9:
    case 10:
      finish_picture();
      break;
    case 11:
      flush();
      break;
    case 2:
    case 3:
    case 4:
      log.push_back("data partitioning is not supported");
      break;
    default:
      break;
  }
}

// first VCL NAL unit of a primary coded picture, clause 7.4.1.2.4
static bool new_picture(const SliceHeader& a, const SliceHeader& b, const Sps& sps) {
  if (a.frame_num != b.frame_num) return true;
  if (a.pic_parameter_set_id != b.pic_parameter_set_id) return true;
  if (a.field_pic_flag != b.field_pic_flag) return true;
  if (a.field_pic_flag && a.bottom_field_flag != b.bottom_field_flag) return true;
  if ((a.nal_ref_idc == 0) != (b.nal_ref_idc == 0)) return true;
  if (sps.pic_order_cnt_type == 0 &&
      (a.pic_order_cnt_lsb != b.pic_order_cnt_lsb || a.delta_pic_order_cnt_bottom != b.delta_pic_order_cnt_bottom))
    return true;
  if (sps.pic_order_cnt_type == 1 &&
      (a.delta_pic_order_cnt[0] != b.delta_pic_order_cnt[0] || a.delta_pic_order_cnt[1] != b.delta_pic_order_cnt[1]))
    return true;
  if (a.idr() != b.idr()) return true;
  if (a.idr() && b.idr() && a.idr_pic_id != b.idr_pic_id) return true;
  return false;
}

void H264Driver::handle_slice(const MemReader& mem, const NalUnit& nal) {
  BitReader br(&mem, nal.addr + nal.header_bytes, nal.addr + nal.size);
  SliceHeader sh;
  std::string err;
  if (!parse_slice_header(br, nal, sps_, pps_, sh, err)) {
    log.push_back("slice header: " + err);
    return;
  }
  if (sh.redundant_pic_cnt > 0) return;
  const Pps& pps = pps_[sh.pic_parameter_set_id];
  const Sps& sps = sps_[pps.seq_parameter_set_id];
  if (have_cur_ && new_picture(last_sh_, sh, cur_sps_)) finish_picture();
  if (!have_cur_) {
    cur_sps_ = sps;
    cur_pps_ = pps;
    start_picture(sh);
  }
  last_sh_ = sh;
  JobSlice js;
  js.slice_num = (int)cur_job_.slices.size();
  js.first_mb = sh.first_mb_in_slice * (sh.MbaffFrameFlag ? 2 : 1);
  js.data_addr = sh.data_addr;
  js.data_bit = sh.data_bit;
  js.data_zeros_before = sh.data_zeros_before;
  js.end_addr = nal.addr + nal.size;
  js.nal_addr = nal.addr;
  js.raw_slice_type = sh.slice_type;
  js.slice_type = sh.slice_type == 0 || sh.slice_type == 3 ? SLICE_P : sh.slice_type == 1 ? SLICE_B : SLICE_I;
  js.slice_qp = sh.SliceQPY;
  js.cabac_init_idc = sh.cabac_init_idc;
  js.num_ref_l0_minus1 = sh.num_ref_idx_l0_active_minus1;
  js.num_ref_l1_minus1 = sh.num_ref_idx_l1_active_minus1;
  js.direct_spatial = sh.direct_spatial_mv_pred_flag;
  js.deblock_idc = sh.disable_deblocking_filter_idc;
  js.alpha_offset_div2 = sh.slice_alpha_c0_offset_div2;
  js.beta_offset_div2 = sh.slice_beta_offset_div2;
  js.nal_unit_type = nal.nal_unit_type;
  js.nal_ref_idc = nal.nal_ref_idc;
  if (sh.slice_type == 3 || sh.slice_type == 4) log.push_back("SP/SI slices are not supported");
  if (sh.has_pred_weight_table) {
    js.explicit_weights = true;
    js.luma_log2_weight_denom = sh.luma_log2_weight_denom;
    js.chroma_log2_weight_denom = sh.chroma_log2_weight_denom;
    for (int l = 0; l < 2; ++l)
      for (int i = 0; i < 32; ++i) {
        const PredWeight& w = sh.weights[l][i];
        WeightEntry& e = js.weights[l][i];
        e.luma_flag = w.luma_weight_flag;
        e.chroma_flag = w.chroma_weight_flag;
        e.luma_weight = w.luma_weight;
        e.luma_offset = w.luma_offset;
        for (int c = 0; c < 2; ++c) {
          e.chroma_weight[c] = w.chroma_weight[c];
          e.chroma_offset[c] = w.chroma_offset[c];
        }
      }
  }
  if (sh.slice_type != 2 && sh.slice_type != 4) build_ref_lists(sh, js);
  cur_job_.slices.push_back(js);
}

int H264Driver::free_slot() const {
  bool used[17] = {};
  for (auto& f : fs_)
    if (f.in_use) used[f.slot] = true;
  for (int i = 0; i < 17; ++i)
    if (!used[i]) return i;
  return -1;
}

void H264Driver::start_picture(const SliceHeader& sh) {
  const Sps& sps = cur_sps_;
  const Pps& pps = cur_pps_;
  have_cur_ = true;
  cur_sh_ = sh;
  cur_mmco5_ = sh.has_mmco5();
  cur_parity_ = sh.field_pic_flag ? (sh.bottom_field_flag ? 2 : 1) : 0;

  if (active_sps_ != pps.seq_parameter_set_id || sh.idr()) {
    int n = sps.dpb_frames();
    if (n != dpb_size_ && active_sps_ >= 0 && !sh.idr()) log.push_back("SPS change without IDR");
    dpb_size_ = n;
    active_sps_ = pps.seq_parameter_set_id;
  }

  // second field of a pair
  cur_second_field_ = false;
  if (cur_parity_ != 0 && prev_pic_was_field_ && prev_pic_fs_ >= 0 && fs_[prev_pic_fs_].in_use &&
      prev_pic_parity_ != cur_parity_ && prev_pic_frame_num_ == sh.frame_num &&
      ((prev_pic_ref_ != 0) == (sh.nal_ref_idc != 0)) && (!sh.idr() || prev_pic_idr_)) {
    FrameStore& f = fs_[prev_pic_fs_];
    if (!f.decoded[cur_parity_ - 1] && f.decoded[2 - cur_parity_]) cur_second_field_ = true;
  }

  if (!sh.idr() && !cur_second_field_) handle_frame_num_gap(sh);
  compute_poc(sh);

  if (cur_second_field_) {
    cur_fs_ = prev_pic_fs_;
  } else {
    int slot = free_slot();
    int idx = -1;
    for (int i = 0; i < (int)fs_.size(); ++i)
      if (!fs_[i].in_use) {
        idx = i;
        break;
      }
    if (slot < 0 || idx < 0) {
      // A DPB of at most 16 frames always leaves a store free. Bump and then
      // drop the oldest store to recover all the same.
      log.push_back("no free DPB slot");
      bump();
      remove_unused();
      slot = free_slot();
      for (int i = 0; i < (int)fs_.size(); ++i)
        if (!fs_[i].in_use) {
          idx = i;
          break;
        }
      if (slot < 0 || idx < 0) {
        fs_[0] = FrameStore();
        slot = free_slot();
        idx = 0;
      }
    }
    FrameStore f;
    f.in_use = true;
    f.slot = slot;
    f.frame_num = sh.frame_num;
    f.decoded[0] = f.decoded[1] = false;
    fs_[idx] = f;
    cur_fs_ = idx;
  }

  // picture job
  PictureJob& j = cur_job_;
  j = PictureJob();
  j.seq = seq_++;
  j.structure = sh.field_pic_flag ? (sh.bottom_field_flag ? PIC_BOTTOM : PIC_TOP) : (sh.MbaffFrameFlag ? PIC_MBAFF : PIC_FRAME);
  j.chroma = sps.ChromaArrayType();
  j.interlaced = !sps.frame_mbs_only_flag;
  j.reference = sh.nal_ref_idc != 0;
  j.cabac = pps.entropy_coding_mode_flag;
  j.transform_8x8_mode = pps.transform_8x8_mode_flag;
  j.constrained_intra_pred = pps.constrained_intra_pred_flag;
  j.weighted_pred = pps.weighted_pred_flag;
  j.weighted_bipred_idc = pps.weighted_bipred_idc;
  j.direct_8x8_inference = sps.direct_8x8_inference_flag;
  j.cb_qp_offset = pps.chroma_qp_index_offset;
  j.cr_qp_offset = pps.second_chroma_qp_index_offset;
  j.width_mbs = sps.PicWidthInMbs();
  j.height_mbs = sps.FrameHeightInMbs();
  j.pic_mbs = j.width_mbs * j.height_mbs / (sh.field_pic_flag ? 2 : 1);
  j.target_dpb = fs_[cur_fs_].slot;
  j.crop_x = sps.crop_x();
  j.crop_y = sps.crop_y();
  j.crop_width = sps.crop_width();
  j.crop_height = sps.crop_height();

  // scaling lists to raster order
  ScalingMatrix m = resolve_pic_scaling(sps, pps);
  for (int i = 0; i < 6; ++i)
    for (int k = 0; k < 16; ++k) j.scaling4x4[i][kZigzag4x4[k]] = m.l4[i][k];
  for (int i = 0; i < 2; ++i)
    for (int k = 0; k < 64; ++k) j.scaling8x8[i][kZigzag8x8[k]] = m.l8[i][k];

  j.poc_top = cur_poc_[0];
  j.poc_bottom = cur_poc_[1];
  j.poc = cur_parity_ == 1 ? cur_poc_[0] : cur_parity_ == 2 ? cur_poc_[1] : std::min(cur_poc_[0], cur_poc_[1]);
  j.idr = sh.idr();
  j.frame_num = sh.frame_num;
  j.bit_depth_luma = 8 + sps.bit_depth_luma_minus8;
  j.bit_depth_chroma = 8 + sps.bit_depth_chroma_minus8;
  j.transform_bypass = sps.qpprime_y_zero_transform_bypass_flag;

  // concealment reference, the complete frame nearest in POC
  j.conceal_ref_valid = false;
  {
    int best = -1, bestd = 0;
    for (int i = 0; i < (int)fs_.size(); ++i) {
      const FrameStore& f = fs_[i];
      if (!f.in_use || i == cur_fs_ || f.non_existing || !(f.decoded[0] && f.decoded[1])) continue;
      int d = std::abs(f.frame_poc() - j.poc);
      if (best < 0 || d < bestd) {
        best = i;
        bestd = d;
      }
    }
    if (best >= 0) {
      j.conceal_ref_valid = true;
      j.conceal_ref_dpb = fs_[best].slot;
    }
  }
}

void H264Driver::compute_poc(const SliceHeader& sh) {
  const Sps& sps = cur_sps_;
  int top = 0, bottom = 0;
  int max_frame_num = sps.MaxFrameNum();
  int frame_num_offset = 0;
  if (sps.pic_order_cnt_type != 0) {
    if (sh.idr())
      frame_num_offset = 0;
    else if (prev_frame_num_ > sh.frame_num)
      frame_num_offset = prev_frame_num_offset_ + max_frame_num;
    else
      frame_num_offset = prev_frame_num_offset_;
  }
  if (sps.pic_order_cnt_type == 0) {
    int prev_msb, prev_lsb;
    if (sh.idr()) {
      prev_msb = prev_lsb = 0;
    } else {
      prev_msb = prev_poc_msb_;
      prev_lsb = prev_poc_lsb_;
    }
    int max_lsb = sps.MaxPicOrderCntLsb();
    int lsb = sh.pic_order_cnt_lsb;
    int msb;
    if (lsb < prev_lsb && (prev_lsb - lsb) >= max_lsb / 2)
      msb = prev_msb + max_lsb;
    else if (lsb > prev_lsb && (lsb - prev_lsb) > max_lsb / 2)
      msb = prev_msb - max_lsb;
    else
      msb = prev_msb;
    if (!sh.bottom_field_flag || !sh.field_pic_flag) {
      top = msb + lsb;
      if (!sh.field_pic_flag) bottom = top + sh.delta_pic_order_cnt_bottom;
    } else {
      bottom = msb + lsb;
    }
    if (sh.nal_ref_idc != 0) {
      // finish_picture adjusts these after an mmco 5
      prev_poc_msb_ = msb;
      prev_poc_lsb_ = lsb;
    }
  } else if (sps.pic_order_cnt_type == 1) {
    int n = sps.num_ref_frames_in_pic_order_cnt_cycle;
    int abs_frame_num = n != 0 ? frame_num_offset + sh.frame_num : 0;
    if (sh.nal_ref_idc == 0 && abs_frame_num > 0) --abs_frame_num;
    int expected = 0;
    if (abs_frame_num > 0) {
      int cycle_cnt = (abs_frame_num - 1) / n;
      int in_cycle = (abs_frame_num - 1) % n;
      int delta_per_cycle = 0;
      for (int i = 0; i < n; ++i) delta_per_cycle += sps.offset_for_ref_frame[i];
      expected = cycle_cnt * delta_per_cycle;
      for (int i = 0; i <= in_cycle; ++i) expected += sps.offset_for_ref_frame[i];
    }
    if (sh.nal_ref_idc == 0) expected += sps.offset_for_non_ref_pic;
    if (!sh.field_pic_flag) {
      top = expected + sh.delta_pic_order_cnt[0];
      bottom = top + sps.offset_for_top_to_bottom_field + sh.delta_pic_order_cnt[1];
    } else if (!sh.bottom_field_flag) {
      top = expected + sh.delta_pic_order_cnt[0];
    } else {
      bottom = expected + sps.offset_for_top_to_bottom_field + sh.delta_pic_order_cnt[0];
    }
  } else {
    int temp;
    if (sh.idr())
      temp = 0;
    else if (sh.nal_ref_idc == 0)
      temp = 2 * (frame_num_offset + sh.frame_num) - 1;
    else
      temp = 2 * (frame_num_offset + sh.frame_num);
    if (!sh.field_pic_flag)
      top = bottom = temp;
    else if (!sh.bottom_field_flag)
      top = temp;
    else
      bottom = temp;
  }
  prev_frame_num_offset_ = frame_num_offset;
  prev_frame_num_ = sh.frame_num;
  cur_poc_[0] = top;
  cur_poc_[1] = bottom;
  if (sh.field_pic_flag) {
    // other field
    if (sh.bottom_field_flag)
      cur_poc_[0] = bottom;
    else
      cur_poc_[1] = top;
  }
}

void H264Driver::handle_frame_num_gap(const SliceHeader& sh) {
  const Sps& sps = cur_sps_;
  int max = sps.MaxFrameNum();
  if (sh.frame_num == prev_ref_frame_num_ || sh.frame_num == (prev_ref_frame_num_ + 1) % max) return;
  if (!sps.gaps_in_frame_num_value_allowed_flag) log.push_back("frame_num gap (not allowed by the SPS), inferring frames");
  int unused = (prev_ref_frame_num_ + 1) % max;
  int guard = 0;
  while (unused != sh.frame_num && guard++ < max) {
    // non-existing short-term frame, marked by sliding window first
    int saved_fn = cur_sh_.frame_num;
    cur_sh_.frame_num = unused;
    sliding_window();
    cur_sh_.frame_num = saved_fn;
    remove_unused();
    int in_dpb = 0;
    for (auto& f : fs_)
      if (f.in_use) ++in_dpb;
    while (in_dpb >= dpb_size_) {
      int before = in_dpb;
      bump();
      remove_unused();
      in_dpb = 0;
      for (auto& f : fs_)
        if (f.in_use) ++in_dpb;
      if (in_dpb == before) break;
    }
    int idx = -1;
    for (int i = 0; i < (int)fs_.size(); ++i)
      if (!fs_[i].in_use) {
        idx = i;
        break;
      }
    if (idx < 0) break;
    FrameStore f;
    f.in_use = true;
    f.slot = free_slot();
    f.frame_num = unused;
    f.non_existing = true;
    f.ref[0] = f.ref[1] = 1;
    f.decoded[0] = f.decoded[1] = true;
    f.poc[0] = f.poc[1] = 0;
    f.output_needed = false;
    fs_[idx] = f;
    prev_ref_frame_num_ = unused;
    // POC types 1 and 2 follow the inferred frames
    if (prev_frame_num_ > unused) prev_frame_num_offset_ += max;
    prev_frame_num_ = unused;
    unused = (unused + 1) % max;
  }
}

int H264Driver::pic_num(const FrameStore& f, int parity) const {
  if (cur_parity_ == 0) return f.frame_num_wrap;
  return parity == cur_parity_ ? 2 * f.frame_num_wrap + 1 : 2 * f.frame_num_wrap;
}

int H264Driver::long_term_pic_num(const FrameStore& f, int parity) const {
  if (cur_parity_ == 0) return f.long_term_frame_idx;
  return parity == cur_parity_ ? 2 * f.long_term_frame_idx + 1 : 2 * f.long_term_frame_idx;
}

// kind 1 short-term, 2 long-term, parity 0 the whole frame
bool H264Driver::field_is_ref(const FrameStore& f, int parity, int kind) const {
  if (parity == 0) return f.decoded[0] && f.decoded[1] && f.ref[0] == kind && f.ref[1] == kind;
  return f.decoded[parity - 1] && f.ref[parity - 1] == kind;
}

RefEntry H264Driver::make_entry(const PicRef& r) const {
  RefEntry e;
  if (r.fs < 0) return e;
  const FrameStore& f = fs_[r.fs];
  e.valid = true;
  e.dpb = f.slot;
  e.parity = r.parity;
  e.long_term = r.parity == 0 ? (f.ref[0] == 2 && f.ref[1] == 2) : f.ref[r.parity - 1] == 2;
  e.poc_top = f.poc[0];
  e.poc_bottom = f.poc[1];
  e.poc = r.parity == 0 ? std::min(f.poc[0], f.poc[1]) : f.poc[r.parity - 1];
  return e;
}

void H264Driver::build_ref_lists(const SliceHeader& sh, JobSlice& js) {
  const Sps& sps = cur_sps_;
  int max_frame_num = sps.MaxFrameNum();
  // FrameNumWrap, clause 8.2.4.1
  for (auto& f : fs_) {
    if (!f.in_use) continue;
    f.frame_num_wrap = f.frame_num > sh.frame_num ? f.frame_num - max_frame_num : f.frame_num;
  }
  int cur_poc = cur_parity_ == 1 ? cur_poc_[0] : cur_parity_ == 2 ? cur_poc_[1] : std::min(cur_poc_[0], cur_poc_[1]);
  std::vector<PicRef> list[2];
  auto usable = [&](int i) { return fs_[i].in_use && (i != cur_fs_ || (cur_second_field_ && cur_parity_ != 0)); };
  bool is_b = sh.slice_type == 1;
  if (cur_parity_ == 0) {
    // frames, clauses 8.2.4.2.1 and 8.2.4.2.3
    std::vector<int> st, lt;
    for (int i = 0; i < (int)fs_.size(); ++i) {
      if (!usable(i) || i == cur_fs_) continue;
      if (field_is_ref(fs_[i], 0, 1)) st.push_back(i);
      if (field_is_ref(fs_[i], 0, 2)) lt.push_back(i);
    }
    std::sort(lt.begin(), lt.end(), [&](int a, int b) { return fs_[a].long_term_frame_idx < fs_[b].long_term_frame_idx; });
    if (!is_b) {
      std::sort(st.begin(), st.end(), [&](int a, int b) { return fs_[a].frame_num_wrap > fs_[b].frame_num_wrap; });
      for (int i : st) list[0].push_back({i, 0});
      for (int i : lt) list[0].push_back({i, 0});
    } else {
      std::vector<int> before, after;
      for (int i : st) {
        if (fs_[i].non_existing) continue;
        if (fs_[i].frame_poc() <= cur_poc)
          before.push_back(i);
        else
          after.push_back(i);
      }
      std::sort(before.begin(), before.end(), [&](int a, int b) { return fs_[a].frame_poc() > fs_[b].frame_poc(); });
      std::sort(after.begin(), after.end(), [&](int a, int b) { return fs_[a].frame_poc() < fs_[b].frame_poc(); });
      for (int i : before) list[0].push_back({i, 0});
      for (int i : after) list[0].push_back({i, 0});
      for (int i : after) list[1].push_back({i, 0});
      for (int i : before) list[1].push_back({i, 0});
      for (int i : lt) {
        list[0].push_back({i, 0});
        list[1].push_back({i, 0});
      }
    }
  } else {
    // fields, clauses 8.2.4.2.2, 8.2.4.2.4 and 8.2.4.2.5
    int same = cur_parity_, opp = 3 - cur_parity_;
    auto any_ref = [&](int i, int kind) {
      const FrameStore& f = fs_[i];
      bool r = false;
      for (int p = 0; p < 2; ++p)
        if (f.decoded[p] && f.ref[p] == kind) r = true;
      return r;
    };
    auto alternate = [&](const std::vector<int>& frames, int kind, std::vector<PicRef>& out) {
      size_t i = 0, j = 0, n = frames.size();
      bool same_turn = true;
      for (;;) {
        while (i < n && !field_is_ref(fs_[frames[i]], same, kind)) ++i;
        while (j < n && !field_is_ref(fs_[frames[j]], opp, kind)) ++j;
        if (i >= n && j >= n) break;
        bool take_same = same_turn ? (i < n) : !(j < n);
        if (take_same)
          out.push_back({frames[i++], same});
        else
          out.push_back({frames[j++], opp});
        same_turn = !same_turn;
      }
    };
    std::vector<int> st, lt;
    for (int i = 0; i < (int)fs_.size(); ++i) {
      if (!usable(i)) continue;
      if (any_ref(i, 1)) st.push_back(i);
      if (any_ref(i, 2)) lt.push_back(i);
    }
    std::sort(lt.begin(), lt.end(), [&](int a, int b) { return fs_[a].long_term_frame_idx < fs_[b].long_term_frame_idx; });
    auto st_poc = [&](int i) {
      // over the fields marked short-term
      const FrameStore& f = fs_[i];
      bool t = f.decoded[0] && f.ref[0] == 1, b = f.decoded[1] && f.ref[1] == 1;
      if (t && b) return std::min(f.poc[0], f.poc[1]);
      return t ? f.poc[0] : f.poc[1];
    };
    if (!is_b) {
      std::sort(st.begin(), st.end(), [&](int a, int b) { return fs_[a].frame_num_wrap > fs_[b].frame_num_wrap; });
      alternate(st, 1, list[0]);
      alternate(lt, 2, list[0]);
    } else {
      std::vector<int> before, after, l0, l1;
      for (int i : st) {
        if (fs_[i].non_existing) continue;
        if (st_poc(i) <= cur_poc)
          before.push_back(i);
        else
          after.push_back(i);
      }
      std::sort(before.begin(), before.end(), [&](int a, int b) { return st_poc(a) > st_poc(b); });
      std::sort(after.begin(), after.end(), [&](int a, int b) { return st_poc(a) < st_poc(b); });
      l0 = before;
      l0.insert(l0.end(), after.begin(), after.end());
      l1 = after;
      l1.insert(l1.end(), before.begin(), before.end());
      alternate(l0, 1, list[0]);
      alternate(l1, 1, list[1]);
      alternate(lt, 2, list[0]);
      alternate(lt, 2, list[1]);
    }
  }
  if (is_b && list[1].size() > 1 && list[0].size() == list[1].size()) {
    bool same = true;
    for (size_t k = 0; k < list[0].size(); ++k)
      if (list[0][k].fs != list[1][k].fs || list[0][k].parity != list[1][k].parity) same = false;
    if (same) std::swap(list[1][0], list[1][1]);
  }
  int nact[2] = {sh.num_ref_idx_l0_active_minus1 + 1, sh.num_ref_idx_l1_active_minus1 + 1};
  // modification, clause 8.2.4.3
  int max_pic_num = cur_parity_ == 0 ? max_frame_num : 2 * max_frame_num;
  int curr_pic_num = cur_parity_ == 0 ? sh.frame_num : 2 * sh.frame_num + 1;
  for (int l = 0; l < (is_b ? 2 : 1); ++l) {
    std::vector<PicRef>& L = list[l];
    L.resize(nact[l]);  // pads with "no reference picture"
    if (!sh.ref_pic_list_modification_flag[l]) continue;
    int pred = curr_pic_num;
    int ref_idx = 0;
    for (const RefPicListModOp& op : sh.ref_pic_list_modification[l]) {
      if (ref_idx >= nact[l]) break;
      PicRef found;
      bool is_long = false;
      int num = 0;
      if (op.modification_of_pic_nums_idc < 2) {
        int abs_diff = op.abs_diff_pic_num_minus1 + 1;
        int no_wrap;
        if (op.modification_of_pic_nums_idc == 0) {
          no_wrap = pred - abs_diff;
          if (no_wrap < 0) no_wrap += max_pic_num;
        } else {
          no_wrap = pred + abs_diff;
          if (no_wrap >= max_pic_num) no_wrap -= max_pic_num;
        }
        pred = no_wrap;
        num = no_wrap > curr_pic_num ? no_wrap - max_pic_num : no_wrap;
        for (int i = 0; i < (int)fs_.size() && found.fs < 0; ++i) {
          if (!usable(i)) continue;
          if (cur_parity_ == 0) {
            if (i != cur_fs_ && field_is_ref(fs_[i], 0, 1) && pic_num(fs_[i], 0) == num) found = {i, 0};
          } else {
            for (int p = 1; p <= 2; ++p)
              if (field_is_ref(fs_[i], p, 1) && pic_num(fs_[i], p) == num) found = {i, p};
          }
        }
      } else {
        is_long = true;
        num = op.long_term_pic_num;
        for (int i = 0; i < (int)fs_.size() && found.fs < 0; ++i) {
          if (!usable(i)) continue;
          if (cur_parity_ == 0) {
            if (i != cur_fs_ && field_is_ref(fs_[i], 0, 2) && long_term_pic_num(fs_[i], 0) == num) found = {i, 0};
          } else {
            for (int p = 1; p <= 2; ++p)
              if (field_is_ref(fs_[i], p, 2) && long_term_pic_num(fs_[i], p) == num) found = {i, p};
          }
        }
      }
      if (found.fs < 0) log.push_back("ref_pic_list_modification names a missing picture");
      // insert at ref_idx, shift the rest, remove the duplicate
      L.insert(L.begin() + ref_idx, found);
      ++ref_idx;
      int n_idx = ref_idx;
      for (int c = ref_idx; c < (int)L.size(); ++c) {
        const PicRef& r = L[c];
        bool dup = false;
        if (r.fs >= 0 && found.fs >= 0) {
          const FrameStore& f = fs_[r.fs];
          bool r_long = r.parity == 0 ? field_is_ref(f, 0, 2) : field_is_ref(f, r.parity, 2);
          if (r_long == is_long) {
            int rn = is_long ? long_term_pic_num(f, r.parity) : pic_num(f, r.parity);
            dup = (rn == num);
          }
        }
        if (!dup) L[n_idx++] = L[c];
      }
      L.resize(nact[l]);
    }
  }
  for (int l = 0; l < 2; ++l)
    for (int k = 0; k < 32; ++k) js.ref_list[l][k] = k < (int)list[l].size() ? make_entry(list[l][k]) : RefEntry();
}

void H264Driver::set_field_ref(FrameStore& f, int parity, int val) {
  if (parity == 0) {
    f.ref[0] = f.ref[1] = val;
  } else {
    f.ref[parity - 1] = val;
  }
}

void H264Driver::sliding_window() {
  // clause 8.2.5.3, the caller excludes a second field of a short-term first field
  int num_st = 0, num_lt = 0;
  for (int i = 0; i < (int)fs_.size(); ++i) {
    const FrameStore& f = fs_[i];
    if (!f.in_use || i == cur_fs_) continue;
    bool st = f.ref[0] == 1 || f.ref[1] == 1;
    bool lt = f.ref[0] == 2 || f.ref[1] == 2;
    if (st) ++num_st;
    else if (lt) ++num_lt;
  }
  int max = std::max(cur_sps_.max_num_ref_frames, 1);
  if (num_st + num_lt >= max && num_st > 0) {
    int max_frame_num = cur_sps_.MaxFrameNum();
    int best = -1, best_wrap = 0;
    for (int i = 0; i < (int)fs_.size(); ++i) {
      FrameStore& f = fs_[i];
      if (!f.in_use || i == cur_fs_) continue;
      if (!(f.ref[0] == 1 || f.ref[1] == 1)) continue;
      int wrap = f.frame_num > cur_sh_.frame_num ? f.frame_num - max_frame_num : f.frame_num;
      if (best < 0 || wrap < best_wrap) {
        best = i;
        best_wrap = wrap;
      }
    }
    if (best >= 0) {
      for (int p = 0; p < 2; ++p)
        if (fs_[best].ref[p] == 1) fs_[best].ref[p] = 0;
    }
  }
}

void H264Driver::mark_current() {
  // clause 8.2.5.1
  const SliceHeader& sh = cur_sh_;
  FrameStore& cur = fs_[cur_fs_];
  int max_frame_num = cur_sps_.MaxFrameNum();
  bool cur_long = false;
  if (sh.idr()) {
    for (int i = 0; i < (int)fs_.size(); ++i)
      if (i != cur_fs_) fs_[i].ref[0] = fs_[i].ref[1] = 0;
    if (sh.long_term_reference_flag) {
      cur_long = true;
      cur.long_term_frame_idx = 0;
      max_long_term_frame_idx_ = 0;
    } else {
      max_long_term_frame_idx_ = -1;
    }
  } else if (sh.adaptive_ref_pic_marking_mode_flag) {
    int curr_pic_num = cur_parity_ == 0 ? sh.frame_num : 2 * sh.frame_num + 1;
    for (auto& f : fs_)
      if (f.in_use) f.frame_num_wrap = f.frame_num > sh.frame_num ? f.frame_num - max_frame_num : f.frame_num;
    for (const MmcoOp& op : sh.mmco) {
      int m = op.memory_management_control_operation;
      if (m == 1 || m == 3) {
        int pn = curr_pic_num - (op.difference_of_pic_nums_minus1 + 1);
        // short-term picture
        int fi = -1, par = 0;
        for (int i = 0; i < (int)fs_.size() && fi < 0; ++i) {
          if (!fs_[i].in_use) continue;
          if (cur_parity_ == 0) {
            if (i != cur_fs_ && field_is_ref(fs_[i], 0, 1) && pic_num(fs_[i], 0) == pn) fi = i;
          } else {
            for (int p = 1; p <= 2; ++p)
              if (field_is_ref(fs_[i], p, 1) && pic_num(fs_[i], p) == pn && !(i == cur_fs_ && p == cur_parity_)) {
                fi = i;
                par = p;
              }
          }
        }
        if (fi < 0) {
          log.push_back("MMCO names a missing short-term picture");
          continue;
        }
        if (m == 1) {
          set_field_ref(fs_[fi], par, 0);
        } else {
          int idx = op.long_term_frame_idx;
          // free the index held by another frame
          for (int i = 0; i < (int)fs_.size(); ++i) {
            FrameStore& f = fs_[i];
            if (!f.in_use || i == fi) continue;
            if ((f.ref[0] == 2 || f.ref[1] == 2) && f.long_term_frame_idx == idx) {
              if (f.ref[0] == 2) f.ref[0] = 0;
              if (f.ref[1] == 2) f.ref[1] = 0;
            }
          }
          FrameStore& t = fs_[fi];
          if ((t.ref[0] == 2 || t.ref[1] == 2) && t.long_term_frame_idx != idx) {
            // sibling field with another index
            if (t.ref[0] == 2) t.ref[0] = 0;
            if (t.ref[1] == 2) t.ref[1] = 0;
          }
          set_field_ref(t, par, 2);
          t.long_term_frame_idx = idx;
        }
      } else if (m == 2) {
        int ln = op.long_term_pic_num;
        for (int i = 0; i < (int)fs_.size(); ++i) {
          if (!fs_[i].in_use) continue;
          if (cur_parity_ == 0) {
            if (i != cur_fs_ && field_is_ref(fs_[i], 0, 2) && long_term_pic_num(fs_[i], 0) == ln) set_field_ref(fs_[i], 0, 0);
          } else {
            for (int p = 1; p <= 2; ++p)
              if (field_is_ref(fs_[i], p, 2) && long_term_pic_num(fs_[i], p) == ln) set_field_ref(fs_[i], p, 0);
          }
        }
      } else if (m == 4) {
        max_long_term_frame_idx_ = op.max_long_term_frame_idx_plus1 - 1;
        for (int i = 0; i < (int)fs_.size(); ++i) {
          FrameStore& f = fs_[i];
          if (!f.in_use) continue;
          if ((f.ref[0] == 2 || f.ref[1] == 2) && f.long_term_frame_idx > max_long_term_frame_idx_) {
            if (f.ref[0] == 2) f.ref[0] = 0;
            if (f.ref[1] == 2) f.ref[1] = 0;
          }
        }
      } else if (m == 5) {
        for (int i = 0; i < (int)fs_.size(); ++i)
          if (i != cur_fs_) fs_[i].ref[0] = fs_[i].ref[1] = 0;
        max_long_term_frame_idx_ = -1;
      } else if (m == 6) {
        int idx = op.long_term_frame_idx;
        for (int i = 0; i < (int)fs_.size(); ++i) {
          FrameStore& f = fs_[i];
          if (!f.in_use || i == cur_fs_) continue;
          if ((f.ref[0] == 2 || f.ref[1] == 2) && f.long_term_frame_idx == idx) {
            if (f.ref[0] == 2) f.ref[0] = 0;
            if (f.ref[1] == 2) f.ref[1] = 0;
          }
        }
        if (cur_parity_ != 0 && (cur.ref[0] == 2 || cur.ref[1] == 2) && cur.long_term_frame_idx != idx) {
          if (cur.ref[0] == 2) cur.ref[0] = 0;
          if (cur.ref[1] == 2) cur.ref[1] = 0;
        }
        cur_long = true;
        cur.long_term_frame_idx = idx;
      }
    }
  } else {
    // sliding window, except for the second field of a short-term first field
    bool skip = cur_second_field_ && (cur.ref[2 - cur_parity_] == 1);
    if (!skip) sliding_window();
  }
  set_field_ref(cur, cur_parity_, cur_long ? 2 : 1);
}

void H264Driver::output_fs(int i) {
  FrameStore& f = fs_[i];
  DriverEvent ev;
  ev.kind = DriverEvent::OUTPUT;
  ev.out.dpb = f.slot;
  ev.out.poc = f.frame_poc();
  ev.out.width_mbs = cur_job_.width_mbs;
  ev.out.height_mbs = cur_job_.height_mbs;
  ev.out.crop_x = cur_job_.crop_x;
  ev.out.crop_y = cur_job_.crop_y;
  ev.out.crop_width = cur_job_.crop_width;
  ev.out.crop_height = cur_job_.crop_height;
  ev.out.chroma = cur_job_.chroma;
  ev.out.fields_missing[0] = !f.decoded[0];
  ev.out.fields_missing[1] = !f.decoded[1];
  events.push_back(ev);
  f.output_needed = false;
}

void H264Driver::remove_unused() {
  for (int i = 0; i < (int)fs_.size(); ++i) {
    FrameStore& f = fs_[i];
    if (f.in_use && i != cur_fs_ && !f.output_needed && !f.is_ref()) f = FrameStore();
  }
}

void H264Driver::bump() {
  int best = -1;
  for (int i = 0; i < (int)fs_.size(); ++i) {
    const FrameStore& f = fs_[i];
    if (!f.in_use || !f.output_needed || i == cur_fs_) continue;
    if (best < 0 || f.frame_poc() < fs_[best].frame_poc()) best = i;
  }
  if (best < 0) return;
  output_fs(best);
  if (!fs_[best].is_ref()) fs_[best] = FrameStore();
}

void H264Driver::finish_picture() {
  if (!have_cur_) return;
  have_cur_ = false;
  PictureJob& j = cur_job_;
  if (j.slices.empty()) return;
  j.slices.back().last = true;

  // An intra picture conceals by intra DC prediction, so only pictures with
  // P or B slices keep the concealment reference.
  {
    bool inter = false;
    for (auto& sl : j.slices)
      if (sl.slice_type != SLICE_I) inter = true;
    if (!inter) j.conceal_ref_valid = false;
  }
  DriverEvent ev;
  ev.kind = DriverEvent::DECODE;
  ev.job = j;
  events.push_back(ev);

  const SliceHeader& sh = cur_sh_;
  FrameStore& cur = fs_[cur_fs_];
  int par = cur_parity_;
  // into the frame store
  if (par == 0) {
    cur.decoded[0] = cur.decoded[1] = true;
    cur.poc[0] = cur_poc_[0];
    cur.poc[1] = cur_poc_[1];
  } else {
    cur.decoded[par - 1] = true;
    cur.poc[par - 1] = cur_poc_[par - 1];
  }
  bool is_ref = sh.nal_ref_idc != 0;
  bool mmco5 = cur_mmco5_;

  if (cur_second_field_) {
    if (is_ref) mark_current();
    // output was handled with the first field
  } else {
    if (sh.idr() || mmco5) {
      for (int i = 0; i < (int)fs_.size(); ++i)
        if (i != cur_fs_) fs_[i].ref[0] = fs_[i].ref[1] = 0;
      bool no_output = sh.idr() && sh.no_output_of_prior_pics_flag;
      if (no_output) {
        for (int i = 0; i < (int)fs_.size(); ++i)
          if (i != cur_fs_) fs_[i] = FrameStore();
      } else {
        for (;;) {
          bool any = false;
          for (int i = 0; i < (int)fs_.size(); ++i)
            if (fs_[i].in_use && i != cur_fs_ && fs_[i].output_needed) any = true;
          if (!any) break;
          bump();
        }
        for (int i = 0; i < (int)fs_.size(); ++i)
          if (i != cur_fs_) fs_[i] = FrameStore();
      }
    }
    if (is_ref) mark_current();
    remove_unused();
    cur.output_needed = true;
    // storage, clauses C.4.5.1 and C.4.5.2
    auto fullness = [&]() {
      int n = 0;
      for (int i = 0; i < (int)fs_.size(); ++i)
        if (fs_[i].in_use && i != cur_fs_) ++n;
      return n;
    };
    // a non-reference frame is output at once when it precedes every waiting one, also after a bump
    auto output_directly = [&]() {
      if (is_ref || par != 0) return false;
      for (int i = 0; i < (int)fs_.size(); ++i)
        if (fs_[i].in_use && i != cur_fs_ && fs_[i].output_needed && fs_[i].frame_poc() <= cur.frame_poc()) return false;
      output_fs(cur_fs_);
      cur = FrameStore();
      cur_fs_ = -1;
      return true;
    };
    if (cur_fs_ >= 0) {
      while (fullness() >= dpb_size_) {
        if (output_directly()) break;
        int before = fullness();
        bump();
        remove_unused();
        if (fullness() == before) break;
      }
    }
  }
  if (cur_fs_ >= 0 && !fs_[cur_fs_].in_use) cur_fs_ = -1;

  // state for the next picture
  if (mmco5) {
    // After an mmco 5 the picture counts as frame_num 0 with its POCs
    // relative to the smaller one (clause 8.2.1).
    int temp;
    if (par == 0) {
      temp = std::min(cur_poc_[0], cur_poc_[1]);
    } else {
      temp = cur_poc_[par - 1];
    }
    if (cur_fs_ >= 0) {
      FrameStore& f = fs_[cur_fs_];
      if (par == 0) {
        f.poc[0] -= temp;
        f.poc[1] -= temp;
      } else {
        f.poc[par - 1] -= temp;
      }
      f.frame_num = 0;
    }
    if (cur_sps_.pic_order_cnt_type == 0) {
      prev_poc_msb_ = 0;
      prev_poc_lsb_ = (par == 2) ? 0 : cur_poc_[0] - temp;
    }
    prev_frame_num_offset_ = 0;
    prev_frame_num_ = 0;
  }
  if (is_ref) prev_ref_frame_num_ = mmco5 ? 0 : sh.frame_num;
  prev_pic_was_field_ = par != 0;
  prev_pic_parity_ = par;
  prev_pic_fs_ = cur_second_field_ ? -1 : cur_fs_;
  prev_pic_ref_ = sh.nal_ref_idc;
  prev_pic_idr_ = sh.idr();
  prev_pic_frame_num_ = sh.frame_num;
}

void H264Driver::flush() {
  finish_picture();
  for (;;) {
    bool any = false;
    for (auto& f : fs_)
      if (f.in_use && f.output_needed) any = true;
    if (!any) break;
    int saved = cur_fs_;
    cur_fs_ = -1;
    bump();
    cur_fs_ = saved;
  }
  for (auto& f : fs_) f = FrameStore();
  cur_fs_ = -1;
  prev_pic_fs_ = -1;
}

}  // namespace hv
