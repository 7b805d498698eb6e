#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <random>
#include <string>
#include <vector>

#include "hv_mpeg2.h"

using namespace hv::mpeg2;

namespace {

struct Options {
  int width = 176, height = 144;
  // horizontal_size and vertical_size, the coded size when 0
  int display_width = 0, display_height = 0;
  int matrix_pct = 0;
  int frames = 15;
  int gop = 15;
  int b_frames = 2;
  int field_pct = 100;
  bool progressive = false;
  bool bottom_first = false;
  int dual_prime_pct = 0;
  int skip_pct = 20;
  int intra_pct = 10;
  int large_fcode_pct = 0;
  int slices_per_row = 3;
  // field vectors of frame pictures that reach the first or last row of their field
  int edge_pct = 0;
  bool directed = false;
  uint32_t seed = 1;
  std::string out;
};

class BitWriter {
 public:
  void put(uint32_t value, int n) {
    for (int k = n - 1; k >= 0; --k) {
      current_ = static_cast<uint8_t>((current_ << 1) | ((value >> k) & 1));
      if (++bits_ == 8) {
        bytes_.push_back(current_);
        bits_ = 0;
        current_ = 0;
      }
    }
  }
  void put_code(const char* code) {
    for (const char* c = code; *c; ++c) put(*c == '1', 1);
  }
  void align() {
    while (bits_) put(0, 1);
  }
  void start_code(int code) {
    align();
    put(0x000001, 24);
    put(static_cast<uint32_t>(code), 8);
  }
  std::vector<uint8_t>& bytes() { return bytes_; }
  // back to a byte-aligned size
  void rewind(size_t size) {
    bytes_.resize(size);
    bits_ = 0;
    current_ = 0;
  }

 private:
  std::vector<uint8_t> bytes_;
  uint8_t current_ = 0;
  int bits_ = 0;
};

// longest run of zero bits from byte start on, without the run that ends the data
int zero_run(const std::vector<uint8_t>& bytes, size_t start) {
  int longest = 0, run = 0;
  for (size_t k = start; k < bytes.size(); ++k)
    for (int bit = 7; bit >= 0; --bit) {
      if ((bytes[k] >> bit) & 1) {
        longest = std::max(longest, run);
        run = 0;
      } else {
        ++run;
      }
    }
  return longest;
}

const VlcEntry* find_value(int table, int value, int extra = 0) {
  const VlcTable& t = vlc_table(table);
  for (int i = 0; i < t.count; ++i)
    if (t.entries[i].value == value && t.entries[i].extra == extra) return &t.entries[i];
  return nullptr;
}

class Generator {
 public:
  explicit Generator(const Options& o) : opt_(o), rng_(o.seed) {}
  void run();
  std::vector<uint8_t>& bytes() { return bw_.bytes(); }

 private:
  int rand(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(int pct) { return rand(0, 99) < pct; }

  void sequence_header();
  void picture(int type, int temporal_reference, int structure);
  void directed_picture();
  void copy_macroblock();
  void slice(int row, int first, int last);
  // what a macroblock predicts from, as a skipped B macroblock repeats it
  struct Prediction {
    int flags = 0;
    int motion_type = MOTION_FRAME;
    int vector[2][2][2] = {};
    int select[2][2] = {};
    int dmv[2] = {};
  };

  static int floor_half(int v);
  bool inside(const Prediction& p, int addr) const;
  void dual_prime_vectors(const Prediction& p, int derived[2][2]) const;
  void reset_pmv();
  Prediction b_skip_prediction() const;
  int draw_vector(int r, int s, int t, bool halved);
  int edge_vector(int mb_y);
  void put_vector(int r, int s, int t, int value, bool halved);
  void macroblock(int addr, int increment);
  void block(int b, bool intra);

  Options opt_;
  std::mt19937 rng_;
  BitWriter bw_;

  // picture state
  int type_ = CODING_I;
  int structure_ = CODED_FRAME;
  int f_code_[2][2] = {};
  int dc_precision_ = 0;
  bool frame_pred_frame_dct_ = true;
  bool concealment_vectors_ = false;
  bool intra_vlc_ = false;
  bool alternate_scan_ = false;
  bool dual_prime_allowed_ = false;
  // The second field of the first frame has no reference but the first field,
  // so it has no skipped macroblocks and no P macroblocks without vectors,
  // which predict from the same parity.
  bool opposite_only_ = false;
  int width_mbs_ = 0;

  // slice state
  int dc_pred_[3] = {};
  int pmv_[2][2][2] = {};
  bool prev_intra_ = false;
  Prediction prev_;
};

void Generator::sequence_header() {
  bw_.start_code(0xb3);
  bw_.put(opt_.display_width & 0xfff, 12);
  bw_.put(opt_.display_height & 0xfff, 12);
  bw_.put(1, 4);
  bw_.put(3, 4);
  bw_.put(0x3ffff, 18);
  bw_.put(1, 1);
  bw_.put(112, 10);
  bw_.put(0, 1);

  // a loaded intra matrix with 8 at DC, and the non-intra matrix loaded only with --matrix-pct
  bw_.put(1, 1);
  for (int k = 0; k < 64; ++k) bw_.put(k == 0 ? 8 : 12 + (k * 7) % 23, 8);
  bw_.put(opt_.matrix_pct > 0, 1);
  if (opt_.matrix_pct > 0)
    for (int k = 0; k < 64; ++k) bw_.put(10 + (k * 5) % 19, 8);

  bw_.start_code(0xb5);
  bw_.put(1, 4);
  bw_.put(0x44, 8);
  bw_.put(opt_.progressive, 1);
  bw_.put(1, 2);
  bw_.put(opt_.display_width >> 12, 2);
  bw_.put(opt_.display_height >> 12, 2);
  bw_.put(0, 12);
  bw_.put(1, 1);
  bw_.put(0, 8);
  bw_.put(0, 1);
  bw_.put(0, 2);
  bw_.put(0, 5);

  bw_.start_code(0xb8);
  bw_.put(0, 25 - 13);
  bw_.put(1, 1);
  bw_.put(0, 12);
  bw_.put(1, 1);
  bw_.put(0, 1);
}

void Generator::picture(int type, int temporal_reference, int structure) {
  type_ = type;
  structure_ = structure;
  bw_.start_code(0x00);
  bw_.put(temporal_reference & 0x3ff, 10);
  bw_.put(type, 3);
  bw_.put(0xffff, 16);
  if (type != CODING_I) bw_.put(7, 4);
  if (type == CODING_B) bw_.put(7, 4);
  bw_.put(0, 1);

  // large f_codes give the longest residuals
  for (int s = 0; s < 2; ++s)
    for (int t = 0; t < 2; ++t) {
      const bool used = (s == 0 && type != CODING_I) || (s == 1 && type == CODING_B);
      f_code_[s][t] = used ? (chance(opt_.large_fcode_pct) ? rand(7, 9) : rand(1, 3)) : 15;
    }
  concealment_vectors_ = type == CODING_I ? chance(50) : chance(20);
  if (type == CODING_I && concealment_vectors_) f_code_[0][0] = f_code_[0][1] = rand(1, 3);
  if (opt_.edge_pct > 0 && structure == CODED_FRAME)
    for (int s = 0; s < 2; ++s) {
      if (f_code_[s][1] == 15) continue;
      int needed = 1;
      while (16 * (1 << (needed - 1)) - 1 < opt_.height - 16) ++needed;
      f_code_[s][1] = std::max(f_code_[s][1], needed);
    }
  dc_precision_ = rand(0, 2);
  frame_pred_frame_dct_ = opt_.progressive || (structure == CODED_FRAME && chance(20));
  intra_vlc_ = chance(50);
  alternate_scan_ = chance(50);
  const bool q_scale_type = chance(50);
  dual_prime_allowed_ = type == CODING_P && !frame_pred_frame_dct_ && opt_.dual_prime_pct > 0 && !opposite_only_;

  bw_.start_code(0xb5);
  bw_.put(8, 4);
  for (int s = 0; s < 2; ++s)
    for (int t = 0; t < 2; ++t) bw_.put(f_code_[s][t], 4);
  bw_.put(dc_precision_, 2);
  bw_.put(structure, 2);
  bw_.put(structure == CODED_FRAME && !opt_.progressive ? !opt_.bottom_first : 0, 1);
  bw_.put(frame_pred_frame_dct_, 1);
  bw_.put(concealment_vectors_, 1);
  bw_.put(q_scale_type, 1);
  bw_.put(intra_vlc_, 1);
  bw_.put(alternate_scan_, 1);
  bw_.put(0, 1);
  bw_.put(opt_.progressive, 1);
  bw_.put(opt_.progressive, 1);
  bw_.put(0, 1);

  // new intra and non-intra matrices, which stay in force for the pictures after
  if (opt_.matrix_pct > 0 && chance(opt_.matrix_pct)) {
    bw_.start_code(0xb5);
    bw_.put(3, 4);
    for (int m = 0; m < 2; ++m) {
      bw_.put(1, 1);
      for (int k = 0; k < 64; ++k) bw_.put(m == 0 && k == 0 ? 8 : rand(8, 40), 8);
    }
    bw_.put(0, 2);
  }

  width_mbs_ = opt_.width / 16;
  const int rows = structure == CODED_FRAME ? opt_.height / 16 : opt_.height / 32;
  for (int row = 0; row < rows; ++row) {
    // contiguous slices covering the row
    int first = 0;
    const int count = rand(1, std::min(opt_.slices_per_row, width_mbs_));
    for (int k = 0; k < count; ++k) {
      const int last = k + 1 == count ? width_mbs_ - 1 : rand(first, width_mbs_ - (count - k));
      // a run of 23 zero bits inside the slice would end it, so such a slice is drawn again
      bw_.align();
      const size_t start = bw_.bytes().size();
      do {
        bw_.rewind(start);
        slice(row, first, last);
        bw_.align();
      } while (zero_run(bw_.bytes(), start + 4) >= 23);
      first = last + 1;
    }
  }
}

void Generator::slice(int row, int first, int last) {
  bw_.start_code(1 + (row & 127));
  if (opt_.height > 2800) bw_.put(row >> 7, 3);
  // small quantisers and levels keep every coefficient inside [-2048, 2047]
  // before saturation, where ffmpeg, which does not saturate, agrees
  bw_.put(rand(1, 6), 5);
  if (chance(20)) {
    bw_.put(1, 1);
    bw_.put(0, 1);
    bw_.put(0, 7);
    bw_.put(1, 1);
    bw_.put(rand(0, 255), 8);
  }
  bw_.put(0, 1);

  for (int c = 0; c < 3; ++c) dc_pred_[c] = 1 << (7 + dc_precision_);
  reset_pmv();
  prev_intra_ = false;
  const int base = row * width_mbs_;

  // skip runs end at a coded macroblock, the slice's last one at the latest. A
  // skipped B macroblock predicts by the vector predictors, so a run stops
  // where they would leave the picture.
  int addr = first;
  macroblock(base + first, first + 1);
  while (addr < last) {
    int next = addr + 1;
    const bool may_skip = type_ != CODING_I && !(type_ == CODING_B && prev_intra_) && !opposite_only_;
    if (may_skip && chance(opt_.skip_pct)) {
      const int want = rand(addr + 1, last);
      while (next < want && (type_ != CODING_B || inside(b_skip_prediction(), base + next))) ++next;
    }
    if (next > addr + 1) {
      for (int c = 0; c < 3; ++c) dc_pred_[c] = 1 << (7 + dc_precision_);
      if (type_ == CODING_P) reset_pmv();
    }
    macroblock(base + next, next - addr);
    addr = next;
  }
}

int Generator::floor_half(int v) { return v >= 0 ? v / 2 : -((1 - v) / 2); }

// every sample of the prediction inside the reference, which ffmpeg needs:
// it leaves a block unpredicted when its vector points outside
bool Generator::inside(const Prediction& p, int addr) const {
  const int mb_x = addr % width_mbs_, mb_y = addr / width_mbs_;
  const int width = opt_.width, frame_height = opt_.height, field_height = opt_.height / 2;
  auto fits = [&](int view_height, int vx, int vy, int y0, int h) {
    const int ix = mb_x * 16 + floor_half(vx), iy = y0 + floor_half(vy);
    return ix >= 0 && iy >= 0 && ix + 16 + (vx & 1) <= width && iy + h + (vy & 1) <= view_height;
  };
  const bool field_picture = structure_ != CODED_FRAME;
  for (int s = 0; s < 2; ++s) {
    if (!(p.flags & (s ? MBT_BACKWARD : MBT_FORWARD))) continue;
    const int(*v)[2][2] = p.vector;
    if (p.motion_type == MOTION_DUAL_PRIME) {
      int derived[2][2];
      dual_prime_vectors(p, derived);
      if (!field_picture) {
        if (!fits(field_height, v[0][0][0], v[0][0][1], mb_y * 8, 8)) return false;
        for (int f = 0; f < 2; ++f)
          if (!fits(field_height, derived[f][0], derived[f][1], mb_y * 8, 8)) return false;
      } else if (!fits(field_height, v[0][0][0], v[0][0][1], mb_y * 16, 16) ||
                 !fits(field_height, derived[0][0], derived[0][1], mb_y * 16, 16)) {
        return false;
      }
    } else if (!field_picture && p.motion_type == MOTION_FRAME) {
      if (!fits(frame_height, v[0][s][0], v[0][s][1], mb_y * 16, 16)) return false;
    } else if (!field_picture) {
      for (int f = 0; f < 2; ++f)
        if (!fits(field_height, v[f][s][0], v[f][s][1], mb_y * 8, 8)) return false;
    } else if (p.motion_type == MOTION_16X8) {
      for (int r = 0; r < 2; ++r)
        if (!fits(field_height, v[r][s][0], v[r][s][1], mb_y * 16 + 8 * r, 8)) return false;
    } else if (!fits(field_height, v[0][s][0], v[0][s][1], mb_y * 16, 16)) {
      return false;
    }
  }
  return true;
}

void Generator::dual_prime_vectors(const Prediction& p, int derived[2][2]) const {
  const int vx = p.vector[0][0][0], vy = p.vector[0][0][1];
  const bool frame_picture = structure_ == CODED_FRAME;
  for (int f = 0; f < (frame_picture ? 2 : 1); ++f) {
    int m = 1, e = structure_ == CODED_BOTTOM ? 1 : -1;
    if (frame_picture) {
      m = (f == 0) == !opt_.bottom_first ? 1 : 3;
      e = f == 0 ? -1 : 1;
    }
    derived[f][0] = floor_half(vx * m + (vx > 0)) + p.dmv[0];
    derived[f][1] = floor_half(vy * m + (vy > 0)) + e + p.dmv[1];
  }
}

void Generator::reset_pmv() { memset(pmv_, 0, sizeof pmv_); }

Generator::Prediction Generator::b_skip_prediction() const {
  Prediction p;
  p.flags = prev_.flags;
  p.motion_type = structure_ == CODED_FRAME ? MOTION_FRAME : MOTION_FIELD;
  for (int s = 0; s < 2; ++s) {
    p.vector[0][s][0] = pmv_[0][s][0];
    p.vector[0][s][1] = pmv_[0][s][1];
    p.select[0][s] = structure_ == CODED_BOTTOM;
  }
  return p;
}

// A field vector of a frame picture whose prediction starts at the first row of
// its field or ends at the last, at a full or half sample position.
int Generator::edge_vector(int mb_y) {
  const int y0 = mb_y * 8, field_height = opt_.height / 2;
  const int half = rand(0, 1);
  return chance(50) ? -2 * y0 + half : 2 * (field_height - 8 - y0) - half;
}

// a vector near its predictor mostly, inside the f_code range
int Generator::draw_vector(int r, int s, int t, bool halved) {
  const int f = 1 << (f_code_[s][t] - 1);
  const int base = halved ? floor_half(pmv_[r][s][t]) : pmv_[r][s][t];
  const int value = chance(70) ? base + rand(-6, 6) : rand(-16 * f, 16 * f - 1) / (chance(50) ? 1 : 8);
  return std::max(-16 * f, std::min(16 * f - 1, value));
}

void Generator::put_vector(int r, int s, int t, int value, bool halved) {
  const int f = 1 << (f_code_[s][t] - 1);
  const int prediction = halved ? floor_half(pmv_[r][s][t]) : pmv_[r][s][t];
  int delta = value - prediction;
  if (delta < -16 * f) delta += 32 * f;
  if (delta > 16 * f - 1) delta -= 32 * f;
  int motion_code = 0, residual = 0;
  if (delta != 0) {
    const int magnitude = std::abs(delta);
    motion_code = (magnitude - 1) / f + 1;
    residual = (magnitude - 1) % f;
    if (delta < 0) motion_code = -motion_code;
  }
  bw_.put_code(find_value(VLC_MOTION_CODE, motion_code)->code);
  const int r_size = f_code_[s][t] - 1;
  if (r_size && motion_code) bw_.put(residual, r_size);
  pmv_[r][s][t] = halved ? value * 2 : value;
}

void Generator::macroblock(int addr, int increment) {
  while (increment > 33) {
    bw_.put_code("00000001000");
    increment -= 33;
  }
  bw_.put_code(find_value(VLC_ADDRESS_INCREMENT, increment)->code);

  // macroblock_type
  const int table = type_ == CODING_I ? VLC_MB_TYPE_I : type_ == CODING_P ? VLC_MB_TYPE_P : VLC_MB_TYPE_B;
  const VlcTable& types = vlc_table(table);
  int flags = 0;
  do {
    flags = types.entries[rand(0, types.count - 1)].value;
  } while ((type_ != CODING_I && (flags & MBT_INTRA) && !chance(opt_.intra_pct)) ||
           (opposite_only_ && !(flags & (MBT_INTRA | MBT_FORWARD))));
  const bool intra = flags & MBT_INTRA;
  const bool pattern = flags & MBT_PATTERN;
  const bool field_picture = structure_ != CODED_FRAME;
  const bool frame_picture_halves = !field_picture;

  // motion type and vectors, drawn again until the prediction lies inside the references
  Prediction p;
  p.flags = flags & (MBT_FORWARD | MBT_BACKWARD);
  if (p.flags) {
    bool found = false;
    for (int attempt = 0; attempt < 40 && !found; ++attempt) {
      p.motion_type = MOTION_FRAME;
      if (field_picture || !frame_pred_frame_dct_) {
        do {
          p.motion_type = rand(1, 3);
        } while (p.motion_type == MOTION_DUAL_PRIME &&
                 !(dual_prime_allowed_ && p.flags == MBT_FORWARD && chance(opt_.dual_prime_pct)));
      }
      if (attempt >= 30) p.motion_type = field_picture ? MOTION_FIELD : MOTION_FRAME;
      const bool two = field_picture ? p.motion_type == MOTION_16X8 : p.motion_type == MOTION_FIELD;
      const bool field_format = field_picture || p.motion_type != MOTION_FRAME;
      for (int s = 0; s < 2; ++s)
        for (int r = 0; r < (two ? 2 : 1); ++r) {
          p.select[r][s] = opposite_only_ ? structure_ == CODED_TOP : rand(0, 1);
          for (int t = 0; t < 2; ++t) {
            const bool halved = field_format && t == 1 && frame_picture_halves;
            p.vector[r][s][t] = attempt >= 30 ? 0 : draw_vector(r, s, t, halved);
          }
        }
      if (!field_picture && p.motion_type == MOTION_FIELD && opt_.edge_pct > 0 && attempt < 30)
        for (int s = 0; s < 2; ++s)
          for (int r = 0; r < 2; ++r)
            if (chance(opt_.edge_pct)) p.vector[r][s][1] = edge_vector(addr / width_mbs_);
      if (p.motion_type == MOTION_DUAL_PRIME) {
        p.dmv[0] = rand(-1, 1);
        p.dmv[1] = rand(-1, 1);
      }
      if (attempt >= 30 && field_picture)
        p.select[0][0] = p.select[0][1] = opposite_only_ ? structure_ == CODED_TOP : structure_ == CODED_BOTTOM;
      found = inside(p, addr);
    }
  }

  bw_.put_code(find_value(table, flags)->code);
  if (p.flags && (field_picture || !frame_pred_frame_dct_)) bw_.put(p.motion_type, 2);
  if (!field_picture && !frame_pred_frame_dct_ && (intra || pattern)) bw_.put(rand(0, 1), 1);
  if (flags & MBT_QUANT) bw_.put(rand(1, 6), 5);

  if (intra && concealment_vectors_) {
    if (field_picture) bw_.put(rand(0, 1), 1);
    for (int t = 0; t < 2; ++t) put_vector(0, 0, t, draw_vector(0, 0, t, false), false);
    memcpy(pmv_[1][0], pmv_[0][0], sizeof pmv_[1][0]);
    bw_.put(1, 1);
  } else if (p.flags) {
    const bool dual_prime = p.motion_type == MOTION_DUAL_PRIME;
    const bool two = field_picture ? p.motion_type == MOTION_16X8 : p.motion_type == MOTION_FIELD;
    const bool field_format = field_picture || p.motion_type != MOTION_FRAME;
    for (int s = 0; s < 2; ++s) {
      if (!(p.flags & (s ? MBT_BACKWARD : MBT_FORWARD))) continue;
      for (int r = 0; r < (two ? 2 : 1); ++r) {
        if (two || (field_format && !dual_prime)) bw_.put(p.select[r][s], 1);
        for (int t = 0; t < 2; ++t) {
          put_vector(r, s, t, p.vector[r][s][t], field_format && t == 1 && frame_picture_halves);
          if (dual_prime) bw_.put_code(find_value(VLC_DMVECTOR, p.dmv[t])->code);
        }
      }
      if (!two) memcpy(pmv_[1][s], pmv_[0][s], sizeof pmv_[1][s]);
    }
  }
  if (intra && !concealment_vectors_) reset_pmv();
  if (!intra && type_ == CODING_P && !(flags & MBT_FORWARD)) {
    reset_pmv();
    p.flags = MBT_FORWARD;
    p.motion_type = field_picture ? MOTION_FIELD : MOTION_FRAME;
    p.select[0][0] = structure_ == CODED_BOTTOM;
  }

  int cbp = intra ? 63 : 0;
  if (pattern) {
    cbp = rand(1, 63);
    bw_.put_code(find_value(VLC_CODED_BLOCK_PATTERN, cbp)->code);
  }
  if (!intra)
    for (int c = 0; c < 3; ++c) dc_pred_[c] = 1 << (7 + dc_precision_);
  for (int b = 0; b < 6; ++b)
    if (cbp & (32 >> b)) block(b, intra);
  prev_intra_ = intra;
  prev_ = p;
}

void Generator::block(int b, bool intra) {
  const int table = intra && intra_vlc_ ? VLC_COEF_ONE : VLC_COEF_ZERO;
  int index = 0;
  if (intra) {
    const int component = b < 4 ? 0 : b - 3;
    const int mid = 1 << (7 + dc_precision_);
    const int target = mid + rand(-60, 60) * (1 << dc_precision_);
    const int diff = target - dc_pred_[component];
    dc_pred_[component] = target;
    int size = 0;
    while ((1 << size) <= std::abs(diff)) ++size;
    bw_.put_code(find_value(component ? VLC_DC_SIZE_CHROMA : VLC_DC_SIZE_LUMA, size)->code);
    if (size) bw_.put(diff > 0 ? diff : diff + (1 << size) - 1, size);
    index = 1;
  }

  const int coefs = intra ? rand(0, 4) : rand(1, 4);
  for (int k = 0; k < coefs; ++k) {
    const int room = 63 - index;
    if (room < 0) break;
    const int run = std::min(room, chance(80) ? rand(0, 3) : rand(0, 40));
    const int level = chance(85) ? rand(1, 2) : rand(3, 6);
    const bool negative = chance(50);
    if (!intra && index == 0 && k == 0 && run == 0 && level == 1) {
      bw_.put(1, 1);
      bw_.put(negative, 1);
    } else {
      const VlcEntry* e = find_value(table, run, level);
      if (e) {
        bw_.put_code(e->code);
        bw_.put(negative, 1);
      } else {
        bw_.put_code("000001");
        bw_.put(run, 6);
        bw_.put(static_cast<uint32_t>(negative ? -level : level) & 0xfff, 12);
      }
    }
    index += run + 1;
  }
  bw_.put_code(table == VLC_COEF_ONE ? "0110" : "10");
}

// The P picture of --directed, after an I picture: macroblock (0, 1) is field
// predicted from the top field with vector (1, 16) for its top lines and from
// the bottom field with (7, -3) for its bottom lines, with field DCT and blocks
// 2 and 4 coded. Every other macroblock copies its frame position.
void Generator::directed_picture() {
  type_ = CODING_P;
  structure_ = CODED_FRAME;
  bw_.start_code(0x00);
  bw_.put(1, 10);
  bw_.put(CODING_P, 3);
  bw_.put(0xffff, 16);
  bw_.put(7, 4);
  bw_.put(0, 1);

  f_code_[0][0] = 1;
  f_code_[0][1] = 4;
  f_code_[1][0] = f_code_[1][1] = 15;
  dc_precision_ = 0;
  frame_pred_frame_dct_ = false;
  concealment_vectors_ = false;
  intra_vlc_ = false;
  alternate_scan_ = false;
  bw_.start_code(0xb5);
  bw_.put(8, 4);
  for (int s = 0; s < 2; ++s)
    for (int t = 0; t < 2; ++t) bw_.put(f_code_[s][t], 4);
  bw_.put(0, 2);
  bw_.put(CODED_FRAME, 2);
  // top_field_first, then every other flag clear
  bw_.put(1, 1);
  bw_.put(0, 9);

  width_mbs_ = opt_.width / 16;
  for (int row = 0; row < opt_.height / 16; ++row) {
    bw_.start_code(1 + row);
    bw_.put(rand(1, 6), 5);
    bw_.put(0, 1);
    reset_pmv();
    for (int column = 0; column < width_mbs_; ++column) {
      if (row != 1 || column != 0) {
        copy_macroblock();
        continue;
      }
      bw_.put_code(find_value(VLC_ADDRESS_INCREMENT, 1)->code);
      bw_.put_code(find_value(VLC_MB_TYPE_P, MBT_FORWARD | MBT_PATTERN)->code);
      bw_.put(MOTION_FIELD, 2);
      bw_.put(1, 1);
      bw_.put(0, 1);
      put_vector(0, 0, 0, 1, false);
      put_vector(0, 0, 1, 16, true);
      bw_.put(1, 1);
      put_vector(1, 0, 0, 7, false);
      put_vector(1, 0, 1, -3, true);
      bw_.put_code(find_value(VLC_CODED_BLOCK_PATTERN, (32 >> 2) | (32 >> 4))->code);
      block(2, false);
      block(4, false);
    }
  }
}

// forward frame prediction with a zero vector and no residual
void Generator::copy_macroblock() {
  bw_.put_code(find_value(VLC_ADDRESS_INCREMENT, 1)->code);
  bw_.put_code(find_value(VLC_MB_TYPE_P, MBT_FORWARD)->code);
  bw_.put(MOTION_FRAME, 2);
  for (int t = 0; t < 2; ++t) put_vector(0, 0, t, 0, false);
  memcpy(pmv_[1][0], pmv_[0][0], sizeof pmv_[1][0]);
}

void Generator::run() {
  sequence_header();
  if (opt_.directed) {
    picture(CODING_I, 0, CODED_FRAME);
    directed_picture();
    bw_.start_code(0xb7);
    return;
  }

  // frames in coding order: I, then P with the B frames before it in display order
  std::vector<std::pair<int, int>> order;  // type, display index
  for (int gop_start = 0; gop_start < opt_.frames; gop_start += opt_.gop) {
    const int gop_end = std::min(opt_.frames, gop_start + opt_.gop);
    order.push_back({CODING_I, gop_start});
    int previous = gop_start;
    while (previous + 1 < gop_end) {
      const int next = std::min(gop_end - 1, previous + opt_.b_frames + 1);
      order.push_back({CODING_P, next});
      for (int d = previous + 1; d < next; ++d) order.push_back({CODING_B, d});
      previous = next;
    }
  }

  for (const auto& frame : order) {
    const int temporal_reference = frame.second % opt_.gop;
    if (opt_.progressive || !chance(opt_.field_pct)) {
      picture(frame.first, temporal_reference, CODED_FRAME);
      continue;
    }
    const int first = opt_.bottom_first ? CODED_BOTTOM : CODED_TOP;
    const int second = 3 - first;
    picture(frame.first, temporal_reference, first);
    opposite_only_ = frame.second == 0;
    picture(frame.first == CODING_I ? CODING_P : frame.first, temporal_reference, second);
    opposite_only_ = false;
  }
  bw_.start_code(0xb7);
}

void usage() {
  fprintf(stderr,
          "usage: hv_mpeg2_gen --out FILE [--size WxH] [--frames N] [--gop N] [--b-frames N] [--progressive]\n"
          "                    [--field-pct P] [--bottom-first] [--dual-prime-pct P] [--skip-pct P]\n"
          "                    [--intra-pct P] [--large-fcode-pct P] [--slices-per-row N] [--seed S]\n"
          "                    [--display WxH] [--matrix-pct P] [--edge-pct P] [--directed]\n");
}

}  // namespace

int main(int argc, char** argv) {
  Options opt;
  for (int i = 1; i < argc; ++i) {
    const std::string a = argv[i];
    auto value = [&]() -> const char* {
      if (i + 1 >= argc) {
        usage();
        exit(2);
      }
      return argv[++i];
    };
    if (a == "--out") {
      opt.out = value();
    } else if (a == "--size") {
      if (sscanf(value(), "%dx%d", &opt.width, &opt.height) != 2) {
        usage();
        return 2;
      }
    } else if (a == "--display") {
      if (sscanf(value(), "%dx%d", &opt.display_width, &opt.display_height) != 2) {
        usage();
        return 2;
      }
    } else if (a == "--matrix-pct") {
      opt.matrix_pct = atoi(value());
    } else if (a == "--frames") {
      opt.frames = atoi(value());
    } else if (a == "--gop") {
      opt.gop = atoi(value());
    } else if (a == "--b-frames") {
      opt.b_frames = atoi(value());
    } else if (a == "--progressive") {
      opt.progressive = true;
    } else if (a == "--field-pct") {
      opt.field_pct = atoi(value());
    } else if (a == "--bottom-first") {
      opt.bottom_first = true;
    } else if (a == "--dual-prime-pct") {
      opt.dual_prime_pct = atoi(value());
    } else if (a == "--skip-pct") {
      opt.skip_pct = atoi(value());
    } else if (a == "--intra-pct") {
      opt.intra_pct = atoi(value());
    } else if (a == "--large-fcode-pct") {
      opt.large_fcode_pct = atoi(value());
    } else if (a == "--slices-per-row") {
      opt.slices_per_row = atoi(value());
    } else if (a == "--edge-pct") {
      opt.edge_pct = atoi(value());
    } else if (a == "--directed") {
      opt.directed = true;
    } else if (a == "--seed") {
      opt.seed = static_cast<uint32_t>(strtoul(value(), nullptr, 0));
    } else {
      usage();
      return 2;
    }
  }
  const int row_height = opt.progressive ? 16 : 32;
  if (!opt.display_width) opt.display_width = opt.width;
  if (!opt.display_height) opt.display_height = opt.height;
  const bool display_fits = (opt.display_width + 15) / 16 * 16 == opt.width &&
                            (opt.display_height + row_height - 1) / row_height * row_height == opt.height;
  if (!display_fits) {
    fprintf(stderr, "hv_mpeg2_gen: --display must round up to the --size in macroblocks\n");
    return 2;
  }
  if (opt.directed && opt.height > 2800) {
    fprintf(stderr, "hv_mpeg2_gen: --directed writes no slice_vertical_position_extension\n");
    return 2;
  }
  if (opt.out.empty() || opt.width < 48 || opt.width % 16 || opt.height < 48 || opt.height % row_height ||
      opt.frames < 1 || opt.gop < 1 || opt.slices_per_row < 1) {
    usage();
    return 2;
  }

  Generator generator(opt);
  generator.run();
  FILE* f = fopen(opt.out.c_str(), "wb");
  if (!f) {
    fprintf(stderr, "hv_mpeg2_gen: cannot write %s\n", opt.out.c_str());
    return 2;
  }
  fwrite(generator.bytes().data(), 1, generator.bytes().size(), f);
  fclose(f);
  return 0;
}
