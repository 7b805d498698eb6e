#include "hv_mpeg2.h"

#include <cstring>

#include "hv_idct.h"
#include "hv_inter_pred.h"
#include "hv_mq.h"

namespace hv::mpeg2 {

namespace {

int floor_half(int v) { return v >= 0 ? v / 2 : -((1 - v) / 2); }
int clamp(int v, int lo, int hi) { return v < lo ? lo : v > hi ? hi : v; }
uint8_t clip_pixel(int v) { return static_cast<uint8_t>(clamp(v, 0, 255)); }

// direct lookup of every table on its longest code
struct Lookup {
  int bits = 0;
  std::vector<int16_t> entry;
  std::vector<uint8_t> length;
};

const Lookup& lookup(int which) {
  static Lookup tables[NUM_VLC_TABLES];
  static bool built = false;
  if (!built) {
    for (int t = 0; t < NUM_VLC_TABLES; ++t) {
      const VlcTable& table = vlc_table(t);
      Lookup& l = tables[t];
      for (int i = 0; i < table.count; ++i) l.bits = std::max<int>(l.bits, strlen(table.entries[i].code));
      l.entry.assign(size_t{1} << l.bits, -1);
      l.length.assign(size_t{1} << l.bits, 0);
      for (int i = 0; i < table.count; ++i) {
        const char* code = table.entries[i].code;
        const int n = strlen(code);
        uint32_t prefix = 0;
        for (int k = 0; k < n; ++k) prefix = (prefix << 1) | (code[k] == '1');
        const uint32_t first = prefix << (l.bits - n), count = 1u << (l.bits - n);
        for (uint32_t k = 0; k < count; ++k) {
          l.entry[first + k] = static_cast<int16_t>(i);
          l.length[first + k] = static_cast<uint8_t>(n);
        }
      }
    }
    built = true;
  }
  return tables[which];
}

// 8x8 block b8 of a 16x16 luma array or the chroma block as four 4x4 quadrants
int quadrant(int row, int col) { return ((row & 7) >= 4 ? 2 : 0) + ((col & 7) >= 4 ? 1 : 0); }
int in_quadrant(int row, int col) { return (row & 3) * 4 + (col & 3); }

}  // namespace

// reads the picture's copied data, zeros past its end
class Model::Bits {
 public:
  explicit Bits(const std::vector<uint8_t>& data) : data_(data), size_bits_(data.size() * 8) {}

  uint32_t peek(int n) const {
    uint64_t window = 0;
    const size_t byte = pos_ / 8;
    for (int k = 0; k < 8; ++k) window = (window << 8) | (byte + k < data_.size() ? data_[byte + k] : 0);
    window <<= pos_ % 8;
    return static_cast<uint32_t>(window >> (64 - n));
  }
  uint32_t read(int n) {
    const uint32_t v = n ? peek(n) : 0;
    skip(n);
    return v;
  }
  void skip(int n) {
    pos_ += n;
    if (pos_ > size_bits_) overrun_ = true;
  }
  bool vlc(int which, const VlcEntry*& out) {
    const Lookup& l = lookup(which);
    const uint32_t prefix = peek(l.bits);
    const int index = l.entry[prefix];
    if (index < 0) return false;
    skip(l.length[prefix]);
    out = &vlc_table(which).entries[index];
    return true;
  }
  void seek(size_t bit) {
    pos_ = bit;
    overrun_ = false;
  }
  size_t pos() const { return pos_; }
  bool overrun() const { return overrun_; }

 private:
  const std::vector<uint8_t>& data_;
  size_t size_bits_;
  size_t pos_ = 0;
  bool overrun_ = false;
};

struct Model::SliceState {
  int row = 0;
  int quant = 1;
  int dc_pred[3] = {};
  int pmv[2][2][2] = {};
  bool prev_intra = false;
  int prev_addr = -1;

  void reset_dc(int precision) { dc_pred[0] = dc_pred[1] = dc_pred[2] = 1 << (7 + precision); }
  void reset_pmv() { memset(pmv, 0, sizeof pmv); }
};

Model::Model() {}

uint8_t& Model::sample(int plane, int x, int y) {
  Frame& f = dpb_[job_->target_dpb];
  const int row = picture_row(y);
  if (plane == 0) return f.y[static_cast<size_t>(row) * f.width + x];
  return (plane == 1 ? f.cb : f.cr)[static_cast<size_t>(row) * f.cwidth + x];
}

const Frame& Model::reference_frame(int dpb) {
  const int w = width_mbs_ * 16, h = job_->height_mbs * 16;
  if (dpb >= job_->n_dpb) fence_ = true;
  if (dpb >= 0 && dpb < job_->n_dpb && dpb < 17 && dpb_[dpb].width == w && dpb_[dpb].height == h) return dpb_[dpb];
  if (gray_.width != w || gray_.height != h) {
    gray_.alloc(w, h, w / 2, h / 2);
    std::fill(gray_.y.begin(), gray_.y.end(), 128);
  }
  return gray_;
}

Mpeg2Result Model::decode_picture(const Job& job, const MemReader& mem) {
  Mpeg2Result result;
  job_ = &job;
  field_ = job.field();
  bottom_ = job.bottom();
  width_mbs_ = job.width_mbs;
  rows_ = field_ ? job.height_mbs / 2 : job.height_mbs;
  pic_mbs_ = width_mbs_ * rows_;
  slice_num_ = 0;
  fence_ = false;

  Frame& target = dpb_[job.target_dpb];
  const int w = width_mbs_ * 16, h = job.height_mbs * 16;
  if (target.width != w || target.height != h) target.alloc(w, h, w / 2, h / 2);

  memset(quant_table_, 0, sizeof quant_table_);
  memcpy(quant_table_, job.quant, 128);

  records_.assign(pic_mbs_, MbRecord());
  info_.assign(pic_mbs_, MbInfo());
  for (int a = 0; a < pic_mbs_; ++a) {
    records_[a].addr = info_[a].addr = a;
    records_[a].mb_x = a % width_mbs_;
    records_[a].mb_y = a / width_mbs_;
  }

  // the slice entry's bytes, nothing at or beyond its end address
  std::vector<uint8_t> data;
  if (job.end_addr > job.data_addr) {
    data.resize(job.end_addr - job.data_addr);
    for (size_t k = 0; k < data.size(); ++k) data[k] = mem.read8(job.data_addr + k);
  }
  Bits bits(data);

  int last_mb = -1;
  size_t search = 0;
  previous_failed_ = false;
  while (search + 4 <= data.size()) {
    size_t at = search;
    while (at + 4 <= data.size() && !(data[at] == 0 && data[at + 1] == 0 && data[at + 2] == 1)) ++at;
    if (at + 4 > data.size()) break;
    const int code = data[at + 3];
    search = at + 4;
    if (code < 0x01 || code > 0xaf) continue;
    if (last_mb + 1 >= pic_mbs_) {
      result.errors.push_back("slice start code after the last macroblock");
      result.parse_error = true;
      result.skipped_slices++;
      continue;
    }

    bits.seek((at + 4) * 8);
    std::string error;
    const int before = last_mb;
    bool ok = decode_slice(bits, code, last_mb, result, error);
    previous_failed_ = !ok;
    if (ok && bits.overrun()) {
      ok = false;
      error = "slice data runs past the end of the picture data";
    }
    if (!ok) {
      result.errors.push_back("slice " + std::to_string(code) + " at byte " + std::to_string(at) + ": " + error);
      result.parse_error = true;
      if (last_mb == before) result.skipped_slices++;
    } else {
      result.slices++;
    }
    if (last_mb != before) slice_num_++;
  }

  if (last_mb + 1 < pic_mbs_) {
    if (!previous_failed_) result.errors.push_back("picture ends before macroblock " + std::to_string(last_mb + 1));
    result.parse_error = true;
    for (int a = last_mb + 1; a < pic_mbs_; ++a) conceal(a, slice_num_);
  }

  for (const auto& r : records_)
    if (r.concealed) result.concealed++;
  result.mbs = pic_mbs_;
  result.fence = fence_;
  return result;
}

bool Model::decode_slice(Bits& bits, int code, int& last_mb, Mpeg2Result& result, std::string& error) {
  SliceState slice;
  int row = code - 1;
  if (job_->height_mbs * 16 > 2800) row += static_cast<int>(bits.read(3)) << 7;
  slice.row = row;
  slice.quant = static_cast<int>(bits.read(5));
  if (bits.peek(1)) {
    bits.skip(9);  // intra_slice_flag, intra_slice and reserved_bits
    while (bits.read(1)) bits.skip(8);
  } else {
    bits.skip(1);
  }
  if (slice.quant == 0) {
    error = "quantiser_scale_code 0 in the slice header";
    return false;
  }
  if (row >= rows_) {
    error = "slice row " + std::to_string(row) + " beyond the picture";
    return false;
  }
  slice.reset_dc(job_->intra_dc_precision);
  slice.reset_pmv();

  bool first = true;
  int addr = -1;
  while (true) {
    int increment = 0;
    while (true) {
      const VlcEntry* e = nullptr;
      if (!bits.vlc(VLC_ADDRESS_INCREMENT, e)) {
        error = "invalid macroblock_address_increment";
        return false;
      }
      if (e->value == VLC_STUFFING) continue;
      if (e->value == VLC_ADDRESS_ESCAPE) {
        increment += 33;
        continue;
      }
      increment += e->value;
      break;
    }

    if (first) {
      if (increment - 1 >= width_mbs_) {
        error = "first macroblock beyond the row";
        return false;
      }
      addr = row * width_mbs_ + increment - 1;
      if (addr <= last_mb) {
        error = "slice starts at macroblock " + std::to_string(addr) + ", not after " + std::to_string(last_mb);
        return false;
      }
      for (int a = last_mb + 1; a < addr; ++a) conceal(a, slice_num_);
      if (addr > last_mb + 1 && !previous_failed_) {
        result.errors.push_back("macroblocks " + std::to_string(last_mb + 1) + " to " + std::to_string(addr - 1) +
                                " are in no slice");
        result.parse_error = true;
      }
      last_mb = addr - 1;
      first = false;
    } else {
      const int next = addr + increment;
      if (next / width_mbs_ != row || next >= pic_mbs_) {
        error = "macroblock address " + std::to_string(next) + " beyond the row";
        return false;
      }
      if (increment > 1) {
        if (job_->picture_coding_type == CODING_I) {
          error = "skipped macroblock in an I picture";
          return false;
        }
        if (job_->picture_coding_type == CODING_B && slice.prev_intra) {
          error = "skipped macroblock after an intra macroblock in a B picture";
          return false;
        }
        for (int a = addr + 1; a < next; ++a) {
          skip_macroblock(slice, a);
          last_mb = a;
        }
      }
      addr = next;
    }

    if (!decode_macroblock(bits, slice, addr, error)) return false;
    if (bits.overrun()) {
      error = "slice data runs past the end of the picture data";
      return false;
    }
    last_mb = addr;
    if (bits.peek(23) == 0) return true;
  }
}

bool Model::read_motion_vectors(Bits& bits, SliceState& slice, MbInfo& info, int s, int count, bool field_format,
                                bool dual_prime, std::string& error) {
  const bool frame_picture = !field_;
  for (int r = 0; r < count; ++r) {
    if (count == 2 || (field_format && !dual_prime)) info.field_select[r][s] = static_cast<int>(bits.read(1));
    for (int t = 0; t < 2; ++t) {
      const VlcEntry* e = nullptr;
      if (!bits.vlc(VLC_MOTION_CODE, e)) {
        error = "invalid motion_code";
        return false;
      }
      const int motion_code = e->value;
      const int f_code = job_->f_code[s][t];
      if (f_code < 1 || f_code > 9) {
        error = "vector out of range, f_code " + std::to_string(f_code);
        return false;
      }
      const int r_size = f_code - 1;
      const int residual = (r_size && motion_code) ? static_cast<int>(bits.read(r_size)) : 0;
      if (dual_prime) {
        const VlcEntry* d = nullptr;
        if (!bits.vlc(VLC_DMVECTOR, d)) {
          error = "invalid dmvector";
          return false;
        }
        info.dmvector[t] = d->value;
      }

      const int f = 1 << r_size;
      const int high = 16 * f - 1, low = -16 * f, range = 32 * f;
      int delta = motion_code;
      if (f != 1 && motion_code != 0) {
        delta = (std::abs(motion_code) - 1) * f + residual + 1;
        if (motion_code < 0) delta = -delta;
      }
      info.delta[r][s][t] = delta;
      const bool halved = field_format && t == 1 && frame_picture;
      const int prediction = halved ? floor_half(slice.pmv[r][s][t]) : slice.pmv[r][s][t];
      int vector = prediction + delta;
      if (vector < low) vector += range;
      if (vector > high) vector -= range;
      slice.pmv[r][s][t] = halved ? vector * 2 : vector;
      info.vector[r][s][t] = vector;
    }
  }
  if (count == 1)
    for (int t = 0; t < 2; ++t) slice.pmv[1][s][t] = slice.pmv[0][s][t];

  if (dual_prime) {
    const int vx = info.vector[0][s][0], vy = info.vector[0][s][1];
    const int fields = frame_picture ? 2 : 1;
    for (int f = 0; f < fields; ++f) {
      int m = 1, e = bottom_ ? 1 : -1;
      if (frame_picture) {
        m = (f == 0) == job_->top_field_first ? 1 : 3;
        e = f == 0 ? -1 : 1;
      }
      info.dual_prime[f][0] = floor_half(vx * m + (vx > 0)) + info.dmvector[0];
      info.dual_prime[f][1] = floor_half(vy * m + (vy > 0)) + e + info.dmvector[1];
    }
  }
  return true;
}

bool Model::read_block(Bits& bits, SliceState& slice, int block, bool intra, int16_t* level, std::string& error) {
  const uint8_t* scan = kScan[job_->alternate_scan ? 1 : 0];
  int index = 0;
  if (intra) {
    const int component = block < 4 ? 0 : block - 3;
    const VlcEntry* e = nullptr;
    if (!bits.vlc(component ? VLC_DC_SIZE_CHROMA : VLC_DC_SIZE_LUMA, e)) {
      error = "invalid dct_dc_size";
      return false;
    }
    const int size = e->value;
    int differential = 0;
    if (size) {
      const int raw = static_cast<int>(bits.read(size));
      differential = (raw >> (size - 1)) ? raw : raw - ((1 << size) - 1);
    }
    const int dc = slice.dc_pred[component] + differential;
    if (dc < 0 || dc >= (1 << (8 + job_->intra_dc_precision))) {
      error = "intra DC value " + std::to_string(dc) + " out of range";
      return false;
    }
    slice.dc_pred[component] = dc;
    level[0] = static_cast<int16_t>(dc);
    index = 1;
  }

  const int table = intra && job_->intra_vlc_format ? VLC_COEF_ONE : VLC_COEF_ZERO;
  bool first = !intra;
  while (true) {
    int run = 0, value = 0;
    if (first && bits.peek(1)) {
      bits.skip(1);
      value = bits.read(1) ? -1 : 1;
    } else {
      const VlcEntry* e = nullptr;
      if (!bits.vlc(table, e)) {
        error = "invalid DCT coefficient code";
        return false;
      }
      if (e->value == VLC_EOB) {
        if (first) {
          error = "end of block before the first coefficient";
          return false;
        }
        return true;
      }
      if (e->value == VLC_ESCAPE) {
        run = static_cast<int>(bits.read(6));
        const int raw = static_cast<int>(bits.read(12));
        if (raw == 0 || raw == 0x800) {
          error = "forbidden escape level";
          return false;
        }
        value = raw >= 0x800 ? raw - 0x1000 : raw;
      } else {
        run = e->value;
        value = bits.read(1) ? -e->extra : e->extra;
      }
    }
    first = false;
    index += run;
    if (index > 63) {
      error = "coefficient beyond position 63";
      return false;
    }
    level[scan[index]] = static_cast<int16_t>(value);
    index++;
    if (bits.overrun()) {
      error = "block runs past the end of the picture data";
      return false;
    }
  }
}

bool Model::decode_macroblock(Bits& bits, SliceState& slice, int addr, std::string& error) {
  MbInfo info;
  info.addr = addr;
  const int type = job_->picture_coding_type;

  const VlcEntry* e = nullptr;
  const int table = type == CODING_I ? VLC_MB_TYPE_I : type == CODING_P ? VLC_MB_TYPE_P : VLC_MB_TYPE_B;
  if (!bits.vlc(table, e)) {
    error = "invalid macroblock_type";
    return false;
  }
  info.macroblock_type = e->value;
  const bool intra = info.macroblock_type & MBT_INTRA;
  const bool forward = info.macroblock_type & MBT_FORWARD;
  const bool backward = info.macroblock_type & MBT_BACKWARD;
  const bool pattern = info.macroblock_type & MBT_PATTERN;

  if (forward || backward) {
    if (!field_ && job_->frame_pred_frame_dct) {
      info.motion_type = MOTION_FRAME;
    } else {
      info.motion_type = static_cast<int>(bits.read(2));
      if (info.motion_type == 0) {
        error = "reserved motion type";
        return false;
      }
    }
    if (info.motion_type == MOTION_DUAL_PRIME && (type != CODING_P || backward)) {
      error = "dual prime outside a P picture";
      return false;
    }
  }
  if (!field_ && !job_->frame_pred_frame_dct && (intra || pattern)) info.dct_type = bits.read(1);
  if (info.macroblock_type & MBT_QUANT) {
    slice.quant = static_cast<int>(bits.read(5));
    if (slice.quant == 0) {
      error = "quantiser_scale_code 0 in a macroblock";
      return false;
    }
  }
  info.quantiser_scale_code = slice.quant;

  // vectors
  if (intra && job_->concealment_motion_vectors) {
    if (!read_motion_vectors(bits, slice, info, 0, 1, field_, false, error)) return false;
    if (!bits.read(1)) {
      error = "marker bit after concealment vectors is 0";
      return false;
    }
  } else if (forward || backward) {
    int count = 1;
    bool field_format = true;
    const bool dual_prime = info.motion_type == MOTION_DUAL_PRIME;
    if (!field_) {
      count = info.motion_type == MOTION_FIELD ? 2 : 1;
      field_format = info.motion_type != MOTION_FRAME;
    } else {
      count = info.motion_type == MOTION_16X8 ? 2 : 1;
    }
    if (forward && !read_motion_vectors(bits, slice, info, 0, count, field_format, dual_prime, error)) return false;
    if (backward && !read_motion_vectors(bits, slice, info, 1, count, field_format, dual_prime, error)) return false;
  }

  // predictor resets
  if (intra) {
    if (!job_->concealment_motion_vectors) slice.reset_pmv();
  } else {
    slice.reset_dc(job_->intra_dc_precision);
    if (type == CODING_P && !forward) {
      slice.reset_pmv();
      info.motion_type = field_ ? MOTION_FIELD : MOTION_FRAME;
      info.field_select[0][0] = bottom_ ? 1 : 0;
    }
  }

  if (pattern) {
    if (!bits.vlc(VLC_CODED_BLOCK_PATTERN, e)) {
      error = "invalid coded_block_pattern";
      return false;
    }
    info.coded_block_pattern = e->value;
  } else if (intra) {
    info.coded_block_pattern = 63;
  }

  for (int b = 0; b < 6; ++b)
    if (info.coded_block_pattern & (32 >> b))
      if (!read_block(bits, slice, b, intra, info.level[b], error)) return false;

  info_[addr] = info;
  MbRecord& record = records_[addr];
  record.slice_num = slice_num_;
  record.first_in_slice = slice.prev_addr < 0;
  record.kind = intra ? MB_INTRA_DCT : type == CODING_P ? MB_P : MB_B;
  reconstruct(record, info_[addr]);
  slice.prev_intra = intra;
  slice.prev_addr = addr;
  return true;
}

void Model::skip_macroblock(SliceState& slice, int addr) {
  MbInfo info;
  info.addr = addr;
  info.skipped = true;
  info.quantiser_scale_code = slice.quant;
  slice.reset_dc(job_->intra_dc_precision);
  if (job_->picture_coding_type == CODING_P) {
    slice.reset_pmv();
    info.macroblock_type = MBT_FORWARD;
    info.motion_type = field_ ? MOTION_FIELD : MOTION_FRAME;
    info.field_select[0][0] = bottom_ ? 1 : 0;
  } else {
    // the previous macroblock's directions with a frame prediction (field
    // prediction of the same parity in a field picture) by the predictors
    const MbInfo& prev = info_[slice.prev_addr];
    info.macroblock_type = prev.macroblock_type & (MBT_FORWARD | MBT_BACKWARD);
    info.motion_type = field_ ? MOTION_FIELD : MOTION_FRAME;
    for (int s = 0; s < 2; ++s) {
      info.vector[0][s][0] = slice.pmv[0][s][0];
      info.vector[0][s][1] = slice.pmv[0][s][1];
      info.field_select[0][s] = bottom_ ? 1 : 0;
    }
  }
  info_[addr] = info;
  MbRecord& record = records_[addr];
  record.slice_num = slice_num_;
  record.kind = job_->picture_coding_type == CODING_P ? MB_P_SKIP : MB_B_SKIP;
  reconstruct(record, info_[addr]);
  slice.prev_addr = addr;
}

// One field (or the frame) of a reference, predicted at half samples into rows
// row0, row0 + step, ... of the macroblock's prediction. x0, y0, w and h are
// luma in the reference view.
void Model::predict_field(const Frame& ref, int ref_parity, int vx, int vy, int x0, int y0, int w, int h,
                          uint8_t luma[256], uint8_t cb[64], uint8_t cr[64], int row0, int step) {
  const int view_rows = ref_parity ? ref.height / 2 : ref.height;
  auto row_of = [&](int r) { return ref_parity ? 2 * r + (ref_parity == 2 ? 1 : 0) : r; };

  // luma through the chroma path at phases 0 and 4, which is the MPEG table
  {
    const int ix = x0 + floor_half(vx), iy = y0 + floor_half(vy);
    const int stride = 2 * (w + 1);
    uint8_t rect[2 * 17 * 17] = {};
    for (int yy = 0; yy <= h; ++yy) {
      const uint8_t* src = &ref.y[static_cast<size_t>(row_of(clamp(iy + yy, 0, view_rows - 1))) * ref.width];
      for (int xx = 0; xx <= w; ++xx) rect[yy * stride + 2 * xx] = src[clamp(ix + xx, 0, ref.width - 1)];
    }
    uint8_t out[256], unused[256];
    pred_chroma_rect(rect, stride, w, h, (vx & 1) * 4, (vy & 1) * 4, out, unused);
    for (int yy = 0; yy < h; ++yy) memcpy(&luma[(row0 + yy * step) * 16], &out[yy * w], w);
  }

  // chroma of 4:2:0
  {
    const int cvx = vx / 2, cvy = vy / 2;
    const int cw = w / 2, ch = h / 2;
    const int ix = x0 / 2 + floor_half(cvx), iy = y0 / 2 + floor_half(cvy);
    const int view_crows = ref_parity ? ref.cheight / 2 : ref.cheight;
    const int stride = 2 * (cw + 1);
    uint8_t rect[2 * 9 * 9];
    for (int yy = 0; yy <= ch; ++yy) {
      const size_t base = static_cast<size_t>(row_of(clamp(iy + yy, 0, view_crows - 1))) * ref.cwidth;
      for (int xx = 0; xx <= cw; ++xx) {
        const int x = clamp(ix + xx, 0, ref.cwidth - 1);
        rect[yy * stride + 2 * xx] = ref.cb[base + x];
        rect[yy * stride + 2 * xx + 1] = ref.cr[base + x];
      }
    }
    uint8_t out_cb[64], out_cr[64];
    pred_chroma_rect(rect, stride, cw, ch, (cvx & 1) * 4, (cvy & 1) * 4, out_cb, out_cr);
    for (int yy = 0; yy < ch; ++yy) {
      memcpy(&cb[(row0 + yy * step) * 8], &out_cb[yy * cw], cw);
      memcpy(&cr[(row0 + yy * step) * 8], &out_cr[yy * cw], cw);
    }
  }
}

void Model::predict(const MbInfo& info, uint8_t luma[256], uint8_t cb[64], uint8_t cr[64]) {
  const int mb_x = info.addr % width_mbs_, mb_y = info.addr / width_mbs_;
  const int x0 = mb_x * 16;
  const int parity = bottom_ ? 2 : 1;
  uint8_t list_luma[2][256], list_cb[2][64], list_cr[2][64];
  // a P macroblock without forward vectors is predicted with a zero forward vector
  bool used[2] = {(info.macroblock_type & MBT_FORWARD) || job_->picture_coding_type == CODING_P,
                  (info.macroblock_type & MBT_BACKWARD) != 0};

  // the frame that holds the selected field of list s
  auto field_frame = [&](int s, int select_parity) -> const Frame& {
    if (s == 1) return reference_frame(job_->backward_dpb);
    if (job_->second_field && job_->picture_coding_type == CODING_P && select_parity != parity)
      return reference_frame(job_->target_dpb);
    return reference_frame(job_->forward_dpb);
  };

  if (info.motion_type == MOTION_DUAL_PRIME) {
    if (!field_) {
      const Frame& ref = reference_frame(job_->forward_dpb);
      for (int f = 0; f < 2; ++f) {
        predict_field(ref, f + 1, info.vector[0][0][0], info.vector[0][0][1], x0, mb_y * 8, 16, 8,
                      list_luma[0], list_cb[0], list_cr[0], f, 2);
        predict_field(ref, 2 - f, info.dual_prime[f][0], info.dual_prime[f][1], x0, mb_y * 8, 16, 8,
                      list_luma[1], list_cb[1], list_cr[1], f, 2);
      }
    } else {
      const int other = 3 - parity;
      predict_field(field_frame(0, parity), parity, info.vector[0][0][0], info.vector[0][0][1], x0, mb_y * 16, 16,
                    16, list_luma[0], list_cb[0], list_cr[0], 0, 1);
      predict_field(field_frame(0, other), other, info.dual_prime[0][0], info.dual_prime[0][1], x0, mb_y * 16, 16,
                    16, list_luma[1], list_cb[1], list_cr[1], 0, 1);
    }
    used[0] = used[1] = true;
  } else {
    for (int s = 0; s < 2; ++s) {
      if (!used[s]) continue;
      if (!field_ && info.motion_type == MOTION_FRAME) {
        const Frame& ref = reference_frame(s ? job_->backward_dpb : job_->forward_dpb);
        predict_field(ref, 0, info.vector[0][s][0], info.vector[0][s][1], x0, mb_y * 16, 16, 16, list_luma[s],
                      list_cb[s], list_cr[s], 0, 1);
      } else if (!field_) {
        const Frame& ref = reference_frame(s ? job_->backward_dpb : job_->forward_dpb);
        for (int f = 0; f < 2; ++f)
          predict_field(ref, info.field_select[f][s] + 1, info.vector[f][s][0], info.vector[f][s][1], x0, mb_y * 8,
                        16, 8, list_luma[s], list_cb[s], list_cr[s], f, 2);
      } else if (info.motion_type == MOTION_16X8) {
        for (int r = 0; r < 2; ++r) {
          const int select = info.field_select[r][s] + 1;
          uint8_t part_luma[256], part_cb[64], part_cr[64];
          predict_field(field_frame(s, select), select, info.vector[r][s][0], info.vector[r][s][1], x0,
                        mb_y * 16 + 8 * r, 16, 8, part_luma, part_cb, part_cr, 0, 1);
          memcpy(&list_luma[s][r * 128], part_luma, 128);
          memcpy(&list_cb[s][r * 32], part_cb, 32);
          memcpy(&list_cr[s][r * 32], part_cr, 32);
        }
      } else {
        const int select = info.field_select[0][s] + 1;
        predict_field(field_frame(s, select), select, info.vector[0][s][0], info.vector[0][s][1], x0, mb_y * 16, 16,
                      16, list_luma[s], list_cb[s], list_cr[s], 0, 1);
      }
    }
  }

  // one list, or the average of two
  const PredWeights plain{false, 0, 1, 1, 0, 0};
  const bool one = used[0] != used[1];
  const int only = used[1] && !used[0] ? 1 : 0;
  if (one) {
    memcpy(luma, list_luma[only], 256);
    memcpy(cb, list_cb[only], 64);
    memcpy(cr, list_cr[only], 64);
  } else {
    weight_samples(list_luma[0], list_luma[1], 256, true, true, plain, luma);
    weight_samples(list_cb[0], list_cb[1], 64, true, true, plain, cb);
    weight_samples(list_cr[0], list_cr[1], 64, true, true, plain, cr);
  }
}

void Model::finish_record(MbRecord& record, const uint8_t luma[256], const uint8_t cb[64], const uint8_t cr[64]) {
  Frame& f = dpb_[job_->target_dpb];
  const int mb_x = record.mb_x, mb_y = record.mb_y;
  for (int row = 0; row < 16; ++row) {
    memcpy(&f.y[static_cast<size_t>(picture_row(mb_y * 16 + row)) * f.width + mb_x * 16], &luma[row * 16], 16);
    for (int col = 0; col < 16; ++col)
      record.pix[4 * ((row >= 8 ? 2 : 0) + (col >= 8 ? 1 : 0)) + quadrant(row, col)][in_quadrant(row, col)] =
          luma[row * 16 + col];
  }
  for (int row = 0; row < 8; ++row) {
    const size_t at = static_cast<size_t>(picture_row(mb_y * 8 + row)) * f.cwidth + mb_x * 8;
    memcpy(&f.cb[at], &cb[row * 8], 8);
    memcpy(&f.cr[at], &cr[row * 8], 8);
    for (int col = 0; col < 8; ++col) {
      record.pix[BLK_CB + quadrant(row, col)][in_quadrant(row, col)] = cb[row * 8 + col];
      record.pix[BLK_CR + quadrant(row, col)][in_quadrant(row, col)] = cr[row * 8 + col];
    }
  }
  record.decoded = true;
  if (on_mb) on_mb(record);
}

void Model::reconstruct(MbRecord& record, MbInfo& info) {
  const bool intra = info.macroblock_type & MBT_INTRA;
  uint8_t luma[256], cb[64], cr[64];
  if (intra) {
    memset(luma, 0, sizeof luma);
    memset(cb, 0, sizeof cb);
    memset(cr, 0, sizeof cr);
  } else {
    predict(info, luma, cb, cr);
    memcpy(info.pred_luma, luma, sizeof luma);
    memcpy(info.pred_cb, cb, sizeof cb);
    memcpy(info.pred_cr, cr, sizeof cr);
  }

  record.qp_y = info.quantiser_scale_code;
  record.cbp = info.coded_block_pattern;
  record.field = false;

  // vectors of each 4x4 block, by the vector index of its half of the macroblock
  const bool two_halves = info.motion_type == MOTION_DUAL_PRIME ? !field_
                                                                 : (field_ ? info.motion_type == MOTION_16X8
                                                                           : info.motion_type == MOTION_FIELD);
  for (int s = 0; s < 2; ++s) {
    const bool used = info.motion_type == MOTION_DUAL_PRIME ||
                      (!intra && ((info.macroblock_type & (s ? MBT_BACKWARD : MBT_FORWARD)) ||
                                  (s == 0 && job_->picture_coding_type == CODING_P)));
    for (int blk = 0; blk < 16; ++blk) {
      const int r = two_halves && blk >= 8 ? 1 : 0;
      if (!used) {
        record.ref_pic[s][blk] = -1;
        record.mv[s][blk][0] = record.mv[s][blk][1] = 0;
        continue;
      }
      int dpb = s ? job_->backward_dpb : job_->forward_dpb;
      int ref_parity = 0;
      if (info.motion_type == MOTION_DUAL_PRIME) {
        const int same = field_ ? (bottom_ ? 2 : 1) : r + 1;
        ref_parity = s == 0 ? same : 3 - same;
        dpb = job_->forward_dpb;
        if (field_ && s == 1 && job_->second_field) dpb = job_->target_dpb;
        record.mv[s][blk][0] = s == 0 ? info.vector[0][0][0] : info.dual_prime[field_ ? 0 : r][0];
        record.mv[s][blk][1] = s == 0 ? info.vector[0][0][1] : info.dual_prime[field_ ? 0 : r][1];
      } else {
        if (field_ || info.motion_type == MOTION_FIELD) ref_parity = info.field_select[r][s] + 1;
        if (field_ && s == 0 && job_->second_field && job_->picture_coding_type == CODING_P &&
            ref_parity != (bottom_ ? 2 : 1))
          dpb = job_->target_dpb;
        record.mv[s][blk][0] = info.vector[r][s][0];
        record.mv[s][blk][1] = info.vector[r][s][1];
      }
      record.ref_pic[s][blk] = (dpb & 31) | (ref_parity << 5);
    }
  }

  // blocks: levels, coefficients through the inverse quantiser, residuals through the IDCT
  record.coef_sent = 0;
  record.res_sent = 0;
  for (int b = 0; b < 6; ++b) {
    if (!(info.coded_block_pattern & (32 >> b))) continue;
    MqBlock block;
    block.std = MqStd::kMpeg2;
    block.intra = intra;
    block.chroma = b >= 4;
    block.q_scale_type = job_->q_scale_type;
    block.quant = info.quantiser_scale_code;
    block.dc_precision = job_->intra_dc_precision;
    int16_t coef[64], res[64];
    mq_dequant(block, quant_table_, info.level[b], coef);
    idct8x8(coef, res);

    const int coef_base = b < 4 ? 4 * b : b == 4 ? BLK_CB_AC : BLK_CR_AC;
    const int res_base = b < 4 ? 4 * b : b == 4 ? BLK_CB : BLK_CR;
    for (int q = 0; q < 4; ++q) {
      bool nonzero = false;
      for (int k = 0; k < 16; ++k) {
        const int row = (q >> 1) * 4 + k / 4, col = (q & 1) * 4 + k % 4;
        record.coef[coef_base + q][k] = info.level[b][row * 8 + col];
        record.res[res_base + q][k] = res[row * 8 + col];
        nonzero = nonzero || info.level[b][row * 8 + col];
      }
      if (q == 0 || nonzero) record.coef_sent |= 1u << (coef_base + q);
      record.res_sent |= 1u << (res_base + q);
    }

    for (int row = 0; row < 8; ++row)
      for (int col = 0; col < 8; ++col) {
        const int v = res[row * 8 + col];
        if (b < 4) {
          const int y = info.dct_type ? 2 * row + (b >> 1) : 8 * (b >> 1) + row;
          const int x = 8 * (b & 1) + col;
          luma[y * 16 + x] = clip_pixel(luma[y * 16 + x] + v);
        } else {
          uint8_t* plane = b == 4 ? cb : cr;
          plane[row * 8 + col] = clip_pixel(plane[row * 8 + col] + v);
        }
      }
  }
  finish_record(record, luma, cb, cr);
}

// Concealed from the co-located macroblock of the concealment reference, or
// by the DC rule from the left neighbour alone, 128 without one.
void Model::conceal(int addr, int slice_num) {
  MbRecord& record = records_[addr];
  MbInfo& info = info_[addr];
  info = MbInfo();
  info.addr = addr;
  info.concealed = true;
  record = MbRecord();
  record.addr = addr;
  record.mb_x = addr % width_mbs_;
  record.mb_y = addr / width_mbs_;
  record.kind = MB_CONCEAL;
  record.concealed = true;
  record.slice_num = slice_num;

  uint8_t luma[256], cb[64], cr[64];
  const int mb_x = record.mb_x, mb_y = record.mb_y;
  if (job_->conceal_ref_valid) {
    const Frame& ref = reference_frame(job_->conceal_ref_dpb);
    const int parity = field_ ? (bottom_ ? 2 : 1) : 0;
    auto row_of = [&](int r) { return parity ? 2 * r + (parity == 2 ? 1 : 0) : r; };
    for (int row = 0; row < 16; ++row)
      memcpy(&luma[row * 16], &ref.y[static_cast<size_t>(row_of(mb_y * 16 + row)) * ref.width + mb_x * 16], 16);
    for (int row = 0; row < 8; ++row) {
      const size_t base = static_cast<size_t>(row_of(mb_y * 8 + row)) * ref.cwidth + mb_x * 8;
      memcpy(&cb[row * 8], &ref.cb[base], 8);
      memcpy(&cr[row * 8], &ref.cr[base], 8);
    }
    memcpy(info.pred_luma, luma, sizeof luma);
    memcpy(info.pred_cb, cb, sizeof cb);
    memcpy(info.pred_cr, cr, sizeof cr);
  } else if (mb_x > 0) {
    int sum = 0;
    for (int row = 0; row < 16; ++row) sum += sample(0, mb_x * 16 - 1, mb_y * 16 + row);
    memset(luma, (sum + 8) >> 4, sizeof luma);
    for (int plane = 1; plane <= 2; ++plane) {
      uint8_t* out = plane == 1 ? cb : cr;
      for (int half = 0; half < 2; ++half) {
        int part = 0;
        for (int row = 0; row < 4; ++row) part += sample(plane, mb_x * 8 - 1, mb_y * 8 + 4 * half + row);
        memset(&out[half * 32], (part + 2) >> 2, 32);
      }
    }
  } else {
    memset(luma, 128, sizeof luma);
    memset(cb, 128, sizeof cb);
    memset(cr, 128, sizeof cr);
  }
  finish_record(record, luma, cb, cr);
}

}  // namespace hv::mpeg2
