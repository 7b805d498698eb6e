#include "hv_descriptor.h"

#include <cstring>

#include "hv_model.h"
#include "hv_mpeg2.h"

namespace hv {

bool PictureJob::scaling_flat() const {
  for (int i = 0; i < 6; ++i)
    for (int k = 0; k < 16; ++k)
      if (scaling4x4[i][k] != 16) return false;
  for (int i = 0; i < 2; ++i)
    for (int k = 0; k < 64; ++k)
      if (scaling8x8[i][k] != 16) return false;
  return true;
}

void MemImage::write(uint64_t addr, const uint8_t* p, size_t n) {
  for (size_t i = 0; i < n; ++i) {
    uint64_t a = addr + i;
    std::vector<uint8_t>& pg = pages_[a / kPage];
    if (pg.empty()) pg.assign(kPage, 0);
    pg[a % kPage] = p[i];
  }
  last_key_ = ~0ull;
  last_page_ = nullptr;
}

void MemImage::write32(uint64_t addr, uint32_t v) {
  uint8_t b[4] = {(uint8_t)v, (uint8_t)(v >> 8), (uint8_t)(v >> 16), (uint8_t)(v >> 24)};
  write(addr, b, 4);
}

uint8_t MemImage::read8(uint64_t a) const {
  uint64_t key = a / kPage;
  if (key != last_key_) {
    auto it = pages_.find(key);
    last_key_ = key;
    last_page_ = it == pages_.end() ? nullptr : &it->second;
  }
  return last_page_ ? (*last_page_)[a % kPage] : 0;
}

uint32_t MemImage::read32(uint64_t a) const {
  return read8(a) | (read8(a + 1) << 8) | (read8(a + 2) << 16) | ((uint32_t)read8(a + 3) << 24);
}

static uint32_t rd32(const MemReader& m, uint64_t a) {
  return m.read8(a) | (m.read8(a + 1) << 8) | (m.read8(a + 2) << 16) | ((uint32_t)m.read8(a + 3) << 24);
}

static void put32(std::vector<uint8_t>& v, size_t off, uint32_t x) {
  v[off] = (uint8_t)x;
  v[off + 1] = (uint8_t)(x >> 8);
  v[off + 2] = (uint8_t)(x >> 16);
  v[off + 3] = (uint8_t)(x >> 24);
}
static void put16(std::vector<uint8_t>& v, size_t off, int x) {
  v[off] = (uint8_t)x;
  v[off + 1] = (uint8_t)((unsigned)x >> 8);
}
static int sext(uint32_t v, int bits) {
  uint32_t m = 1u << (bits - 1);
  v &= (1u << bits) - 1;
  return (int)((v ^ m) - m);
}

bool colocated_word(const PictureJob& j, uint32_t& word) {
  bool found = false, same = true;
  word = 0;
  for (const auto& s : j.slices) {
    if (s.slice_type != SLICE_B) continue;
    const RefEntry& e = s.ref_list[1][0];
    uint32_t w = e.valid ? (e.dpb & 31) | ((e.parity == 2) << 5) | (1u << 7) : 0;
    if (!found) word = w;
    same = same && (!found || w == word);
    found = true;
  }
  return same;
}

std::vector<uint8_t> descriptor_bytes(const PictureJob& j) {
  std::vector<uint8_t> d(DESC_BYTES, 0);
  uint32_t ctrl = (j.std & 3) | ((j.structure & 3) << 2) | (j.reference << 4) | (j.cabac << 5) |
                  (j.transform_8x8_mode << 6) | (j.constrained_intra_pred << 7) | ((j.chroma & 3) << 8) |
                  (j.weighted_pred << 10) | ((j.weighted_bipred_idc & 3) << 11) | (j.direct_8x8_inference << 13) |
                  (j.conceal_ref_valid << 14) | ((j.target_dpb & 31) << 16) | ((j.conceal_ref_dpb & 31) << 21) |
                  ((uint32_t)j.transform_bypass << 26);
  put32(d, 0, ctrl);
  put32(d, 4, (j.width_mbs & 0x1ff) | ((j.height_mbs & 0x1ff) << 16));
  put32(d, 8, (j.crop_x & 0x1fff) | ((j.crop_y & 0x1fff) << 16));
  put32(d, 12, (j.crop_width & 0x1fff) | ((j.crop_height & 0x1fff) << 16));
  put32(d, 16, (j.cb_qp_offset & 0x1f) | ((j.cr_qp_offset & 0x1f) << 8));
  put32(d, 20, (uint32_t)j.poc);
  put32(d, 24, (uint32_t)j.bs_addr);
  put32(d, 28, (uint32_t)(j.bs_addr >> 32) & 0xff);
  put32(d, 32, j.bs_len);
  put32(d, 36, j.bs_bit & 7);
  put32(d, 40, (uint32_t)j.slice_list_addr);
  put32(d, 44, (uint32_t)(j.slice_list_addr >> 32) & 0xff);
  put32(d, 48, (uint32_t)j.slices.size() & 0x1ffff);
  put32(d, 52, (uint32_t)j.scaling_addr);
  put32(d, 56, (uint32_t)(j.scaling_addr >> 32) & 0xff);
  put32(d, 76, (uint32_t)j.out_luma);
  put32(d, 80, (uint32_t)(j.out_luma >> 32) & 0xff);
  put32(d, 84, (uint32_t)j.out_chroma);
  put32(d, 88, (uint32_t)(j.out_chroma >> 32) & 0xff);
  put32(d, 92, j.out_pitch & 0xffff);
  uint32_t colocated = 0;
  colocated_word(j, colocated);
  put32(d, 112, colocated);
  if (j.interlaced && !j.field()) put32(d, 116, (uint32_t)(j.poc_bottom - j.poc_top));
  return d;
}

std::vector<uint8_t> slice_entry_bytes(const JobSlice& s) {
  std::vector<uint8_t> e(SLICE_ENTRY_BYTES, 0);
  put32(e, 0, (uint32_t)s.data_addr);
  put32(e, 4, ((uint32_t)(s.data_addr >> 32) & 0xff) | ((s.data_bit & 7) << 8));
  put32(e, 8, (uint32_t)s.end_addr);
  put32(e, 12, (uint32_t)(s.end_addr >> 32) & 0xff);
  put32(e, 16, (uint32_t)s.first_mb & 0x1ffff);
  uint32_t w = (s.slice_type & 3) | ((s.slice_qp & 63) << 2) | ((s.cabac_init_idc & 3) << 8) |
               ((s.num_ref_l0_minus1 & 31) << 10) | ((s.num_ref_l1_minus1 & 31) << 15) | (s.direct_spatial << 20) |
               ((s.deblock_idc & 3) << 21) | ((s.alpha_offset_div2 & 15) << 23) | ((s.beta_offset_div2 & 15) << 27);
  put32(e, 20, w);
  put32(e, 24, (uint32_t)s.ref_table);
  put32(e, 28, (uint32_t)(s.ref_table >> 32) & 0xff);
  return e;
}

std::vector<uint8_t> scaling_table_bytes(const PictureJob& j) {
  std::vector<uint8_t> t(SCALING_TABLE_BYTES, 0);
  for (int i = 0; i < 6; ++i)
    for (int k = 0; k < 16; ++k) t[16 * i + k] = j.scaling4x4[i][k];
  for (int i = 0; i < 2; ++i)
    for (int k = 0; k < 64; ++k) t[96 + 64 * i + k] = j.scaling8x8[i][k];
  return t;
}

std::vector<uint8_t> ref_table_bytes(const PictureJob& j, const JobSlice& s) {
  std::vector<uint8_t> t(REF_TABLE_BYTES, 0);
  for (int l = 0; l < 2; ++l)
    for (int i = 0; i < 32; ++i) {
      const RefEntry& e = s.ref_list[l][i];
      if (!e.valid) continue;
      size_t off = 256 * l + 8 * i;
      t[off] = (uint8_t)((e.dpb & 31) | ((e.parity == 2) << 5) | (e.long_term << 6) | (1 << 7));
      put32(t, off + 4, (uint32_t)e.poc);
      if (j.interlaced && e.parity == 0) {
        uint32_t delta = (uint32_t)(e.poc_bottom - e.poc_top);
        t[off + 1] = (uint8_t)delta;
        t[off + 2] = (uint8_t)(delta >> 8);
        t[off + 3] = (uint8_t)(delta >> 16);
      }
    }
  if (s.explicit_weights) {
    for (int l = 0; l < 2; ++l)
      for (int i = 0; i < 32; ++i) {
        const WeightEntry& w = s.weights[l][i];
        size_t off = 512 + 512 * l + 16 * i;
        put16(t, off, w.luma_weight);
        put16(t, off + 2, w.luma_offset);
        put16(t, off + 4, w.chroma_weight[0]);
        put16(t, off + 6, w.chroma_offset[0]);
        put16(t, off + 8, w.chroma_weight[1]);
        put16(t, off + 10, w.chroma_offset[1]);
      }
    put32(t, 1536, (s.luma_log2_weight_denom & 7) | ((s.chroma_log2_weight_denom & 7) << 8));
  }
  // co-located map
  for (int k = 0; k < 64; ++k) t[1600 + k] = 255;
  int n0 = s.num_ref_l0_minus1 + 1;
  for (int i = n0 - 1; i >= 0; --i) {
    const RefEntry& e = s.ref_list[0][i];
    if (!e.valid) continue;
    t[1600 + 2 * (e.dpb & 31) + (e.parity == 2 ? 1 : 0)] = (uint8_t)i;
  }
  return t;
}

static uint64_t align16(uint64_t a) { return (a + 15) & ~15ull; }

uint64_t serialise_job(PictureJob& job, MemImage& mem, uint64_t desc_addr, uint64_t area_addr) {
  uint64_t a = align16(area_addr);

  // D_BS covers the slice NAL units. A job read back from memory has no NAL
  // address, so the data address stands in for it.
  if (!job.slices.empty()) {
    uint64_t lo = job.slices[0].nal_addr ? job.slices[0].nal_addr : job.slices[0].data_addr, hi = 0;
    for (auto& s : job.slices) {
      uint64_t start = s.nal_addr ? s.nal_addr : s.data_addr;
      if (start < lo) lo = start;
      if (s.end_addr > hi) hi = s.end_addr;
    }
    job.bs_addr = lo;
    job.bs_len = (uint32_t)(hi - lo);
    job.bs_bit = 0;
  }

  if (job.scaling_flat()) {
    job.scaling_addr = 0;
  } else {
    job.scaling_addr = a;
    mem.write(a, scaling_table_bytes(job));
    a += SCALING_TABLE_BYTES;
  }

  for (auto& s : job.slices) {
    if (s.slice_type == SLICE_I) {
      s.ref_table = 0;
      continue;
    }
    s.ref_table = a;
    mem.write(a, ref_table_bytes(job, s));
    a += REF_TABLE_BYTES;
  }

  job.slice_list_addr = a;
  for (auto& s : job.slices) {
    mem.write(a, slice_entry_bytes(s));
    a += SLICE_ENTRY_BYTES;
  }
  mem.write(desc_addr, descriptor_bytes(job));
  return align16(a);
}

int read_job(const MemReader& m, uint64_t da, const StreamConfig& sc, PictureJob& j, std::string& err, bool cabac,
             bool interlaced) {
  // descriptor
  j = PictureJob();
  uint32_t w[64];
  for (int i = 0; i < 64; ++i) w[i] = rd32(m, da + 4 * i);
  uint32_t ctrl = w[0];
  j.std = ctrl & 3;
  j.structure = (ctrl >> 2) & 3;
  j.reference = (ctrl >> 4) & 1;
  j.cabac = (ctrl >> 5) & 1;
  j.transform_8x8_mode = (ctrl >> 6) & 1;
  j.constrained_intra_pred = (ctrl >> 7) & 1;
  j.chroma = (ctrl >> 8) & 3;
  j.weighted_pred = (ctrl >> 10) & 1;
  j.weighted_bipred_idc = (ctrl >> 11) & 3;
  j.direct_8x8_inference = (ctrl >> 13) & 1;
  j.conceal_ref_valid = (ctrl >> 14) & 1;
  j.target_dpb = (ctrl >> 16) & 31;
  j.conceal_ref_dpb = (ctrl >> 21) & 31;
  j.transform_bypass = (ctrl >> 26) & 1;
  j.width_mbs = w[1] & 0x1ff;
  j.height_mbs = (w[1] >> 16) & 0x1ff;
  j.crop_x = w[2] & 0x1fff;
  j.crop_y = (w[2] >> 16) & 0x1fff;
  j.crop_width = w[3] & 0x1fff;
  j.crop_height = (w[3] >> 16) & 0x1fff;
  j.cb_qp_offset = sext(w[4], 5);
  j.cr_qp_offset = sext(w[4] >> 8, 5);
  j.poc = (int32_t)w[5];
  j.bs_addr = w[6] | ((uint64_t)(w[7] & 0xff) << 32);
  j.bs_len = w[8];
  j.bs_bit = w[9] & 7;
  j.slice_list_addr = w[10] | ((uint64_t)(w[11] & 0xff) << 32);
  int count = w[12] & 0x1ffff;
  j.scaling_addr = w[13] | ((uint64_t)(w[14] & 0xff) << 32);
  j.out_luma = w[19] | ((uint64_t)(w[20] & 0xff) << 32);
  j.out_chroma = w[21] | ((uint64_t)(w[22] & 0xff) << 32);
  j.out_pitch = w[23] & 0xffff;
  j.pic_mbs = j.width_mbs * j.height_mbs / (j.field() ? 2 : 1);
  j.interlaced = sc.interlaced;
  j.n_dpb = sc.n_dpb;
  j.poc_top = j.poc_bottom = j.poc;
  if (sc.interlaced && !j.field()) {
    // PicOrderCnt of a frame is the smaller of its field order counts
    int delta = (int32_t)w[29];
    (delta >= 0 ? j.poc_bottom : j.poc_top) = j.poc + (delta >= 0 ? delta : -delta);
  }

  // validation
  auto bad = [&](const char* why) {
    err = why;
    return STATUS_DESC_ERROR;
  };
  if (j.std != sc.std) return bad("D_CTRL.STD differs from S_CFG.STD");
  if (j.width_mbs < 3 || j.height_mbs < 3 || j.width_mbs > sc.width_mbs || j.height_mbs > sc.height_mbs)
    return bad("picture size out of range");
  if (j.target_dpb >= sc.n_dpb) return bad("TARGET_DPB not below N_DPB");
  if (j.conceal_ref_valid && j.conceal_ref_dpb >= sc.n_dpb) return bad("CONCEAL_REF_DPB not below N_DPB");
  if ((w[28] & 0x80) && (int)(w[28] & 31) >= sc.n_dpb) return bad("D_COLOC DPB index not below N_DPB");
  if (j.structure != 0 && !sc.interlaced) return bad("field or MBAFF structure in a progressive stream");
  int mbs = j.field() ? j.width_mbs * j.height_mbs / 2 : j.width_mbs * j.height_mbs;
  if (count == 0 || count > mbs) return bad("D_SLICE_COUNT out of range");
  if ((uint64_t)j.bs_len > (uint64_t)mbs * 512 + 1024) return bad("D_BS_LEN too large");
  if (j.crop_width < 1 || j.crop_height < 1 || j.crop_x + j.crop_width > j.width_mbs * 16 ||
      j.crop_y + j.crop_height > j.height_mbs * 16 || (j.crop_x & 1) || (j.crop_y & 1))
    return bad("crop window");
  if (sc.out_fmt == 1) {
    if (j.out_pitch < (uint32_t)j.crop_width || (j.out_pitch & 15) || (j.out_luma & 15) || (j.out_chroma & 15))
      return bad("NV12 output pitch or alignment");
  }

  // tables and slice list
  if (j.scaling_addr) {
    for (int i = 0; i < 6; ++i)
      for (int k = 0; k < 16; ++k) j.scaling4x4[i][k] = m.read8(j.scaling_addr + 16 * i + k);
    for (int i = 0; i < 2; ++i)
      for (int k = 0; k < 64; ++k) j.scaling8x8[i][k] = m.read8(j.scaling_addr + 96 + 64 * i + k);
  } else {
    memset(j.scaling4x4, 16, sizeof j.scaling4x4);
    memset(j.scaling8x8, 16, sizeof j.scaling8x8);
  }
  for (int i = 0; i < count; ++i) {
    uint64_t ea = j.slice_list_addr + (uint64_t)SLICE_ENTRY_BYTES * i;
    uint32_t e[8];
    for (int k = 0; k < 8; ++k) e[k] = rd32(m, ea + 4 * k);
    JobSlice s;
    s.slice_num = i;
    s.last = (i == count - 1);
    s.data_addr = e[0] | ((uint64_t)(e[1] & 0xff) << 32);
    s.data_bit = (e[1] >> 8) & 7;
    s.end_addr = e[2] | ((uint64_t)(e[3] & 0xff) << 32);
    s.first_mb = e[4] & 0x1ffff;
    s.slice_type = e[5] & 3;
    s.slice_qp = (e[5] >> 2) & 63;
    s.cabac_init_idc = (e[5] >> 8) & 3;
    s.num_ref_l0_minus1 = (e[5] >> 10) & 31;
    s.num_ref_l1_minus1 = (e[5] >> 15) & 31;
    s.direct_spatial = (e[5] >> 20) & 1;
    s.deblock_idc = (e[5] >> 21) & 3;
    s.alpha_offset_div2 = sext(e[5] >> 23, 4);
    s.beta_offset_div2 = sext(e[5] >> 27, 4);
    s.ref_table = e[6] | ((uint64_t)(e[7] & 0xff) << 32);
    s.raw_slice_type = s.slice_type == SLICE_P ? 0 : s.slice_type == SLICE_B ? 1 : 2;
    s.entry_error = s.data_addr < j.bs_addr || s.end_addr > j.bs_addr + j.bs_len || s.end_addr <= s.data_addr;
    if (s.slice_type != SLICE_I && s.ref_table) {
      for (int l = 0; l < 2; ++l)
        for (int k = 0; k < 32; ++k) {
          uint64_t ra = s.ref_table + 256 * l + 8 * k;
          uint8_t b = m.read8(ra);
          RefEntry& r = s.ref_list[l][k];
          r.valid = (b >> 7) & 1;
          r.dpb = b & 31;
          r.long_term = (b >> 6) & 1;
          r.parity = j.field() ? (((b >> 5) & 1) ? 2 : 1) : 0;
          r.poc = (int32_t)rd32(m, ra + 4);
          r.poc_top = r.poc_bottom = r.poc;
          if (sc.interlaced && r.parity == 0) {
            int delta = sext(m.read8(ra + 1) | (m.read8(ra + 2) << 8) | (m.read8(ra + 3) << 16), 24);
            (delta >= 0 ? r.poc_bottom : r.poc_top) = r.poc + (delta >= 0 ? delta : -delta);
          }
        }
      s.explicit_weights = (j.weighted_pred && s.slice_type == SLICE_P) ||
                           (j.weighted_bipred_idc == 1 && s.slice_type == SLICE_B);
      if (s.explicit_weights) {
        for (int l = 0; l < 2; ++l)
          for (int k = 0; k < 32; ++k) {
            uint64_t wa = s.ref_table + 512 + 512 * l + 16 * k;
            auto r16 = [&](int o) { return (int)(int16_t)(m.read8(wa + o) | (m.read8(wa + o + 1) << 8)); };
            WeightEntry& we = s.weights[l][k];
            we.luma_weight = r16(0);
            we.luma_offset = r16(2);
            we.chroma_weight[0] = r16(4);
            we.chroma_offset[0] = r16(6);
            we.chroma_weight[1] = r16(8);
            we.chroma_offset[1] = r16(10);
          }
        uint32_t dn = rd32(m, s.ref_table + 1536);
        s.luma_log2_weight_denom = dn & 7;
        s.chroma_log2_weight_denom = (dn >> 8) & 7;
      }
    }
    j.slices.push_back(s);
  }

  // features this build does not decode
  if (j.std != 0) {
    err = "standard not decoded by this build";
    return STATUS_UNSUPPORTED;
  }
  if (j.cabac && !cabac) {
    err = "CABAC";
    return STATUS_UNSUPPORTED;
  }
  if (j.structure != 0 && !interlaced) {
    err = "field or MBAFF structure";
    return STATUS_UNSUPPORTED;
  }
  if (j.chroma == 2 || j.chroma == 3) {
    err = "4:2:2 / 4:4:4";
    return STATUS_UNSUPPORTED;
  }
  if (j.transform_bypass) {
    err = "TRANSFORM_BYPASS";
    return STATUS_UNSUPPORTED;
  }
  return STATUS_OK;
}

Completion read_error_before_start(const Completion& decoded, bool descriptor_lost) {
  Completion c;
  const bool refused = decoded.status == STATUS_DESC_ERROR || decoded.status == STATUS_UNSUPPORTED;
  c.status = refused && !descriptor_lost ? decoded.status : STATUS_AXI_ERROR;
  c.errors.push_back(descriptor_lost ? "AXI error on the descriptor read"
                                     : "AXI error on a table or slice-list read before the picture starts");
  return c;
}

uint64_t dpb_buffer_bytes(int w, int h) { return 640ull * w * h + 832ull * w; }

void write_tiled(const Frame& f, int width_mbs, int height_mbs, int stream_w, int stream_h, bool interlaced,
                 MemImage& mem, uint64_t base, int parity) {
  uint64_t N = (uint64_t)stream_w * stream_h;
  uint8_t buf[256];
  // a field picture writes the row slots of its parity only
  int luma_first = parity == 2 ? 8 : 0, luma_end = parity == 1 ? 8 : 16;
  int chroma_first = luma_first / 2, chroma_end = luma_end / 2;
  for (int my = 0; my < height_mbs; ++my)
    for (int mx = 0; mx < width_mbs; ++mx) {
      uint64_t m = (uint64_t)my * width_mbs + mx;
      for (int k = 0; k < 16; ++k) {
        int row = interlaced ? (k < 8 ? 2 * k : 2 * (k - 8) + 1) : k;
        memcpy(buf + 16 * k, &f.y[(my * 16 + row) * f.width + mx * 16], 16);
      }
      mem.write(base + 256 * m + 16 * luma_first, buf + 16 * luma_first, 16 * (luma_end - luma_first));
      for (int k = 0; k < 8; ++k) {
        int row = interlaced ? (k < 4 ? 2 * k : 2 * (k - 4) + 1) : k;
        for (int x = 0; x < 8; ++x) {
          buf[16 * k + 2 * x] = f.cb[(my * 8 + row) * f.cwidth + mx * 8 + x];
          buf[16 * k + 2 * x + 1] = f.cr[(my * 8 + row) * f.cwidth + mx * 8 + x];
        }
      }
      mem.write(base + 256 * N + 128 * m + 16 * chroma_first, buf + 16 * chroma_first, 16 * (chroma_end - chroma_first));
    }
}

void write_nv12(const Frame& f, int cx, int cy, int cw, int chh, uint32_t pitch, MemImage& mem, uint64_t luma,
                uint64_t chroma, int parity) {
  // a field picture writes the frame rows of its parity only
  auto skip_row = [&](int frame_row) { return parity != 0 && (frame_row & 1) != parity - 1; };
  for (int y = 0; y < chh; ++y)
    if (!skip_row(cy + y)) mem.write(luma + (uint64_t)y * pitch, &f.y[(cy + y) * f.width + cx], cw);

  // odd crop sizes round the chroma plane up
  int chroma_width = (cw + 1) / 2, chroma_height = (chh + 1) / 2;
  std::vector<uint8_t> row(2 * chroma_width);
  for (int y = 0; y < chroma_height; ++y) {
    if (skip_row(cy / 2 + y)) continue;
    for (int x = 0; x < chroma_width; ++x) {
      row[2 * x] = f.cb[(cy / 2 + y) * f.cwidth + cx / 2 + x];
      row[2 * x + 1] = f.cr[(cy / 2 + y) * f.cwidth + cx / 2 + x];
    }
    mem.write(chroma + (uint64_t)y * pitch, row.data(), row.size());
  }
}

Completion hw_decode_picture(H264Model& model, const MemReader& mem, uint64_t desc_addr, const StreamConfig& sc,
                             MemImage* out, const OutputConfig* oc, PictureJob* job_out) {
  Completion c;
  PictureJob job;
  std::string err;
  int st = read_job(mem, desc_addr, sc, job, err, model.options.hw_cabac, model.options.hw_interlaced);
  c.mbs = job.field() ? job.width_mbs * job.height_mbs / 2 : job.width_mbs * job.height_mbs;
  if (job_out) *job_out = job;
  if (st != STATUS_OK) {
    // a picture that never started reports no macroblocks
    c.mbs = 0;
    c.status = st;
    c.errors.push_back(err);
    return c;
  }

  // The hardware keeps 14 bits of each vector component in its motion
  // records, so a used vector outside [-8192, 8191] marks the picture
  // CONCEALED although its macroblock is predicted and not concealed.
  bool vector_range = false;
  auto user_on_mb = model.on_mb;
  model.on_mb = [&](const MbRecord& mb) {
    for (int l = 0; l < 2 && !mb.intra(); ++l)
      for (int k = 0; k < 16; ++k)
        for (int c = 0; c < 2; ++c)
          if (mb.ref_idx[l][k / 4] >= 0 && (mb.mv[l][k][c] < -8192 || mb.mv[l][k][c] > 8191)) vector_range = true;
    if (user_on_mb) user_on_mb(mb);
  };
  PictureResult r = model.decode_picture(job, mem);
  model.on_mb = user_on_mb;
  c.mbs = r.mbs;
  c.concealed = r.concealed;
  c.errors = r.errors;
  if (vector_range) c.errors.push_back("motion vector component outside [-8192, 8191]");
  if (r.fence) c.errors.push_back("reference read of a DPB index not below N_DPB");
  c.status = r.unsupported                                     ? STATUS_UNSUPPORTED
             : r.fence                                         ? STATUS_FENCE_ERROR
             : (r.parse_error || r.concealed || vector_range) ? STATUS_CONCEALED
                                                               : STATUS_OK;

  if (out) {
    const Frame& f = model.dpb(job.target_dpb);
    if (sc.out_fmt == 1)
      write_nv12(f, job.crop_x, job.crop_y, job.crop_width, job.crop_height, job.out_pitch, *out, job.out_luma,
                 job.out_chroma, job.structure == PIC_TOP || job.structure == PIC_BOTTOM ? job.structure : 0);
    if (oc && oc->write_dpb && (sc.out_fmt == 0 || job.reference))
      write_tiled(f, job.width_mbs, job.height_mbs, sc.width_mbs, sc.height_mbs, sc.interlaced, *out,
                  oc->dpb_base[job.target_dpb], job.field() ? job.structure : 0);
  }
  return c;
}


std::vector<uint8_t> mpeg2_descriptor_bytes(const mpeg2::Job& j) {
  std::vector<uint8_t> d(DESC_BYTES, 0);
  const uint32_t ctrl = 1u | ((j.structure & 3) << 2) | (j.reference << 4) | (1u << 8) | (j.conceal_ref_valid << 14) |
                        ((j.target_dpb & 31) << 16) | ((j.conceal_ref_dpb & 31) << 21);
  put32(d, 0, ctrl);
  put32(d, 4, (j.width_mbs & 0x1ff) | ((j.height_mbs & 0x1ff) << 16));
  put32(d, 8, (j.crop_x & 0x1fff) | ((j.crop_y & 0x1fff) << 16));
  put32(d, 12, (j.crop_width & 0x1fff) | ((j.crop_height & 0x1fff) << 16));
  put32(d, 24, (uint32_t)j.bs_addr);
  put32(d, 28, (uint32_t)(j.bs_addr >> 32) & 0xff);
  put32(d, 32, j.bs_len);
  put32(d, 40, (uint32_t)j.slice_list_addr);
  put32(d, 44, (uint32_t)(j.slice_list_addr >> 32) & 0xff);
  put32(d, 48, 1);
  put32(d, 60, (uint32_t)j.quant_addr);
  put32(d, 64, (uint32_t)(j.quant_addr >> 32) & 0xff);
  put32(d, 76, (uint32_t)j.out_luma);
  put32(d, 80, (uint32_t)(j.out_luma >> 32) & 0xff);
  put32(d, 84, (uint32_t)j.out_chroma);
  put32(d, 88, (uint32_t)(j.out_chroma >> 32) & 0xff);
  put32(d, 92, j.out_pitch & 0xffff);
  uint32_t std0 = ((j.picture_coding_type - 1) & 3) | ((j.intra_dc_precision & 3) << 2) | (j.q_scale_type << 4) |
                  (j.alternate_scan << 5) | (j.intra_vlc_format << 6) | (j.frame_pred_frame_dct << 7) |
                  (j.concealment_motion_vectors << 8) | (j.top_field_first << 9) | (j.second_field << 10);
  for (int s = 0; s < 2; ++s)
    for (int t = 0; t < 2; ++t) std0 |= (uint32_t)(j.f_code[s][t] & 15) << (16 + 8 * s + 4 * t);
  put32(d, 96, std0);
  put32(d, 108, (j.forward_dpb & 31) | ((j.backward_dpb & 31) << 8));
  return d;
}

std::vector<uint8_t> mpeg2_slice_entry_bytes(const mpeg2::Job& j) {
  std::vector<uint8_t> e(SLICE_ENTRY_BYTES, 0);
  put32(e, 0, (uint32_t)j.data_addr);
  put32(e, 4, (uint32_t)(j.data_addr >> 32) & 0xff);
  put32(e, 8, (uint32_t)j.end_addr);
  put32(e, 12, (uint32_t)(j.end_addr >> 32) & 0xff);
  put32(e, 20, (j.initial_quant & 63) << 2);
  return e;
}

std::vector<uint8_t> mpeg2_quant_table_bytes(const mpeg2::Job& j) { return std::vector<uint8_t>(j.quant, j.quant + 128); }

uint64_t serialise_mpeg2_job(mpeg2::Job& job, MemImage& mem, uint64_t desc_addr, uint64_t area_addr) {
  uint64_t a = align16(area_addr);
  job.bs_addr = job.data_addr;
  job.bs_len = (uint32_t)(job.end_addr - job.data_addr);
  job.quant_addr = a;
  mem.write(a, mpeg2_quant_table_bytes(job));
  a += 128;
  job.slice_list_addr = a;
  mem.write(a, mpeg2_slice_entry_bytes(job));
  a += SLICE_ENTRY_BYTES;
  mem.write(desc_addr, mpeg2_descriptor_bytes(job));
  return align16(a);
}

int read_mpeg2_job(const MemReader& m, uint64_t da, const StreamConfig& sc, mpeg2::Job& j, std::string& err) {
  j = mpeg2::Job();
  uint32_t w[64];
  for (int i = 0; i < 64; ++i) w[i] = rd32(m, da + 4 * i);
  const int std = w[0] & 3;
  j.structure = (w[0] >> 2) & 3;
  j.reference = (w[0] >> 4) & 1;
  j.conceal_ref_valid = (w[0] >> 14) & 1;
  j.target_dpb = (w[0] >> 16) & 31;
  j.conceal_ref_dpb = (w[0] >> 21) & 31;
  j.width_mbs = w[1] & 0x1ff;
  j.height_mbs = (w[1] >> 16) & 0x1ff;
  j.crop_x = w[2] & 0x1fff;
  j.crop_y = (w[2] >> 16) & 0x1fff;
  j.crop_width = w[3] & 0x1fff;
  j.crop_height = (w[3] >> 16) & 0x1fff;
  j.bs_addr = w[6] | ((uint64_t)(w[7] & 0xff) << 32);
  j.bs_len = w[8];
  j.slice_list_addr = w[10] | ((uint64_t)(w[11] & 0xff) << 32);
  const int count = w[12] & 0x1ffff;
  j.quant_addr = w[15] | ((uint64_t)(w[16] & 0xff) << 32);
  j.out_luma = w[19] | ((uint64_t)(w[20] & 0xff) << 32);
  j.out_chroma = w[21] | ((uint64_t)(w[22] & 0xff) << 32);
  j.out_pitch = w[23] & 0xffff;
  const uint32_t std0 = w[24];
  j.picture_coding_type = (std0 & 3) + 1;
  j.intra_dc_precision = (std0 >> 2) & 3;
  j.q_scale_type = (std0 >> 4) & 1;
  j.alternate_scan = (std0 >> 5) & 1;
  j.intra_vlc_format = (std0 >> 6) & 1;
  j.frame_pred_frame_dct = (std0 >> 7) & 1;
  j.concealment_motion_vectors = (std0 >> 8) & 1;
  j.top_field_first = (std0 >> 9) & 1;
  j.second_field = (std0 >> 10) & 1;
  for (int s = 0; s < 2; ++s)
    for (int t = 0; t < 2; ++t) j.f_code[s][t] = (std0 >> (16 + 8 * s + 4 * t)) & 15;
  j.forward_dpb = w[27] & 31;
  j.backward_dpb = (w[27] >> 8) & 31;
  j.interlaced = sc.interlaced;

  // validation
  auto bad = [&](const char* why) {
    err = why;
    return STATUS_DESC_ERROR;
  };
  if (std != sc.std) return bad("D_CTRL.STD differs from S_CFG.STD");
  if (j.width_mbs < 3 || j.height_mbs < 3 || j.width_mbs > sc.width_mbs || j.height_mbs > sc.height_mbs)
    return bad("picture size out of range");
  if (j.target_dpb >= sc.n_dpb) return bad("TARGET_DPB not below N_DPB");
  if (j.conceal_ref_valid && j.conceal_ref_dpb >= sc.n_dpb) return bad("CONCEAL_REF_DPB not below N_DPB");
  if ((w[28] & 0x80) && (int)(w[28] & 31) >= sc.n_dpb) return bad("D_COLOC DPB index not below N_DPB");
  if (j.structure != PIC_FRAME && !sc.interlaced) return bad("field structure in a progressive stream");
  if (j.structure == PIC_MBAFF) return bad("MBAFF structure in an MPEG-2 picture");
  if (j.field() && (j.height_mbs & 1)) return bad("field picture with an odd HEIGHT_MBS");
  if (count == 0 || count > j.pic_mbs()) return bad("D_SLICE_COUNT out of range");
  if ((uint64_t)j.bs_len > (uint64_t)j.pic_mbs() * 512 + 1024) return bad("D_BS_LEN too large");
  if (j.crop_width < 1 || j.crop_height < 1 || j.crop_x + j.crop_width > j.width_mbs * 16 ||
      j.crop_y + j.crop_height > j.height_mbs * 16 || (j.crop_x & 1) || (j.crop_y & 1))
    return bad("crop window");
  if (sc.out_fmt == 1 &&
      (j.out_pitch < (uint32_t)j.crop_width || (j.out_pitch & 15) || (j.out_luma & 15) || (j.out_chroma & 15)))
    return bad("NV12 output pitch or alignment");

  for (int k = 0; k < 128; ++k) j.quant[k] = m.read8(j.quant_addr + k);
  uint32_t e[8];
  for (int k = 0; k < 8; ++k) e[k] = rd32(m, j.slice_list_addr + 4 * k);
  j.data_addr = e[0] | ((uint64_t)(e[1] & 0xff) << 32);
  j.end_addr = e[2] | ((uint64_t)(e[3] & 0xff) << 32);
  j.initial_quant = (e[5] >> 2) & 63;

  // after validation, because DESC_ERROR ranks above UNSUPPORTED
  if (j.picture_coding_type == mpeg2::CODING_D) {
    err = "D picture";
    return STATUS_UNSUPPORTED;
  }
  return STATUS_OK;
}

Completion hw_decode_mpeg2_picture(mpeg2::Model& model, const MemReader& mem, uint64_t desc_addr,
                                   const StreamConfig& sc, MemImage* out, const OutputConfig* oc, mpeg2::Job* job_out) {
  Completion c;
  mpeg2::Job job;
  std::string err;
  const int st = read_mpeg2_job(mem, desc_addr, sc, job, err);
  if (job_out) *job_out = job;
  if (st != STATUS_OK) {
    c.status = st;
    c.errors.push_back(err);
    return c;
  }

  // an entry outside D_BS_ADDR and D_BS_LEN is not read, so every macroblock is concealed
  const bool usable = job.data_addr >= job.bs_addr && job.end_addr <= job.bs_addr + job.bs_len;
  if (!usable) job.end_addr = job.data_addr;

  // only a prediction that reads the index completes with FENCE_ERROR, so
  // naming one that no macroblock uses is not an error
  job.n_dpb = sc.n_dpb;
  const mpeg2::Mpeg2Result r = model.decode_picture(job, mem);
  c.mbs = r.mbs;
  c.concealed = r.concealed;
  c.errors = r.errors;
  if (!usable) c.errors.insert(c.errors.begin(), "slice entry outside D_BS_ADDR and D_BS_LEN");
  if (r.fence) c.errors.push_back("reference read of a DPB index not below N_DPB");
  c.status = r.fence ? STATUS_FENCE_ERROR : (r.parse_error || r.concealed) ? STATUS_CONCEALED : STATUS_OK;

  if (out) {
    const Frame& f = model.dpb(job.target_dpb);
    if (sc.out_fmt == 1)
      write_nv12(f, job.crop_x, job.crop_y, job.crop_width, job.crop_height, job.out_pitch, *out, job.out_luma,
                 job.out_chroma, job.field() ? job.structure : 0);
    if (oc && oc->write_dpb && (sc.out_fmt == 0 || job.reference))
      write_tiled(f, job.width_mbs, job.height_mbs, sc.width_mbs, sc.height_mbs, sc.interlaced, *out,
                  oc->dpb_base[job.target_dpb], job.field() ? job.structure : 0);
  }
  return c;
}
}  // namespace hv
