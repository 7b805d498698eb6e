#include <algorithm>
#include <cstdio>
#include <cstring>
#include <functional>
#include <iterator>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vhv_nbr_tb.h"
#include "hv_axi_model.h"
#include "mbaff_data.h"
#include "verilated.h"

using hvu::get_bits;
using hvu::put_bits;

namespace {

std::mt19937_64 rng;
int rnd(int n) { return static_cast<int>(rng() % static_cast<uint64_t>(n)); }
bool pct(int p) { return rnd(100) < p; }

using Record = std::vector<uint8_t>;
using mbaff_data::ModelMb;
using mbaff_data::ModelPic;

struct Picture {
  int width, height;
  bool mbaff;
  int lookahead;
  bool late_records = false;  // frame pictures only
  bool reference = true;
  bool colocated = true;
  // 1 top field, 2 bottom field, in an interlaced stream; height counts the field's rows
  int field = 0;
  bool interlaced = false;
  bool col_bottom = false;
  int col_fill = 0;  // ColFill, what the co-located store holds
  const ModelPic* model = nullptr;  // syntax and unfiltered records from a reference model decode
};

// co-located store ahead of a picture: memory as found, a random structure per frame
// macroblock pair, field pairs of MBAFF frames only, or field pictures only
enum ColFill { kColAsFound = 0, kColMixed, kColFieldPairs, kColFieldPictures };

uint64_t get_field(const Record& r, int lsb, int width) {
  uint64_t v = 0;
  for (int b = 0; b < width; b++) v |= static_cast<uint64_t>((r[static_cast<size_t>((lsb + b) / 8)] >> ((lsb + b) % 8)) & 1) << b;
  return v;
}

void set_field(Record& r, int lsb, int width, uint64_t v) {
  for (int b = 0; b < width; b++) {
    size_t byte = static_cast<size_t>((lsb + b) / 8);
    uint8_t mask = static_cast<uint8_t>(1u << ((lsb + b) % 8));
    r[byte] = static_cast<uint8_t>(((v >> b) & 1) ? (r[byte] | mask) : (r[byte] & ~mask));
  }
}

// bit positions of the record fields, least significant first as hv_pkg packs them
namespace unf {
constexpr int kChromaLast = 0, kChromaPrev = 128, kLumaLast = 256, kLumaPrev = 384, kField = 512, kSlice = 513,
              kKind = 530, kKindPrev = 534;
}
namespace syn {
constexpr int kCrCoded = 48, kModes = 59, kCrTotal = 75,
              kCbTotal = 85, kLumaTotal = 95, kChromaMode = 115, kCbp = 117, kT8 = 123, kField = 124, kSlice = 125,
              kKind = 142, kCabacOwn = 146, kCabacTop = 280, kTopSyn = 414;
constexpr int kCabacBits = 134;
constexpr int kTopKind = kTopSyn + 76;
}

// unfiltered record of one model macroblock: its last two rows, Cb and Cr interleaved
Record unf_record(const ModelMb& m) {
  Record r(128, 0);
  for (int k = 0; k < 16; k++) {
    r[static_cast<size_t>(unf::kLumaLast / 8 + k)] = static_cast<uint8_t>(m.luma(k, 15));
    r[static_cast<size_t>(unf::kLumaPrev / 8 + k)] = static_cast<uint8_t>(m.luma(k, 14));
    r[static_cast<size_t>(unf::kChromaLast / 8 + k)] = static_cast<uint8_t>(m.chroma(k % 2, k / 2, 7));
    r[static_cast<size_t>(unf::kChromaPrev / 8 + k)] = static_cast<uint8_t>(m.chroma(k % 2, k / 2, 6));
  }
  set_field(r, unf::kField, 1, m.field);
  set_field(r, unf::kSlice, 17, static_cast<uint64_t>(m.slice));
  set_field(r, unf::kKind, 4, static_cast<uint64_t>(m.kind));
  return r;
}

// expected pair record: frame rows 30 and 31 of the pair, each with the
// kind of the macroblock that holds it
Record unf_pair_record(const ModelMb& top, const ModelMb& bottom) {
  Record r(128, 0);
  auto holder = [&](int row, int& mb_row) -> const ModelMb& {
    mb_row = bottom.field ? row / 2 : row % 16;
    bool in_bottom = bottom.field ? (row & 1) : row >= 16;
    return in_bottom ? bottom : top;
  };
  int luma_row = 0, chroma_row = 0;
  for (int k = 0; k < 16; k++) {
    const ModelMb& l31 = holder(31, luma_row);
    r[static_cast<size_t>(unf::kLumaLast / 8 + k)] = static_cast<uint8_t>(l31.luma(k, luma_row));
    const ModelMb& l30 = holder(30, luma_row);
    r[static_cast<size_t>(unf::kLumaPrev / 8 + k)] = static_cast<uint8_t>(l30.luma(k, luma_row));
  }
  auto chroma_holder = [&](int row, int& mb_row) -> const ModelMb& {
    mb_row = bottom.field ? row / 2 : row % 8;
    bool in_bottom = bottom.field ? (row & 1) : row >= 8;
    return in_bottom ? bottom : top;
  };
  for (int k = 0; k < 16; k++) {
    const ModelMb& c15 = chroma_holder(15, chroma_row);
    r[static_cast<size_t>(unf::kChromaLast / 8 + k)] = static_cast<uint8_t>(c15.chroma(k % 2, k / 2, chroma_row));
    const ModelMb& c14 = chroma_holder(14, chroma_row);
    r[static_cast<size_t>(unf::kChromaPrev / 8 + k)] = static_cast<uint8_t>(c14.chroma(k % 2, k / 2, chroma_row));
  }
  set_field(r, unf::kField, 1, bottom.field);
  set_field(r, unf::kSlice, 17, static_cast<uint64_t>(bottom.slice));
  set_field(r, unf::kKind, 4, static_cast<uint64_t>(holder(31, luma_row).kind));
  set_field(r, unf::kKindPrev, 4, static_cast<uint64_t>(holder(30, luma_row).kind));
  return r;
}

// syntax fields of the bottom row of 4x4 blocks of one model macroblock
void put_syn_fields(Record& r, const ModelMb& m, int kind_lsb, int t8_lsb, int cbp_lsb, int cm_lsb, int total_lsb,
                    int modes_lsb, int coded_lsb) {
  const int bottom_blocks[4] = {10, 11, 14, 15};
  set_field(r, kind_lsb, 4, static_cast<uint64_t>(m.kind));
  set_field(r, t8_lsb, 1, static_cast<uint64_t>(m.t8));
  set_field(r, cbp_lsb, 6, static_cast<uint64_t>(m.cbp));
  set_field(r, cm_lsb, 2, static_cast<uint64_t>(m.cm));
  for (int i = 0; i < 4; i++) {
    set_field(r, total_lsb + 20 + 5 * i, 5, static_cast<uint64_t>(m.total_luma[bottom_blocks[i]]));
    set_field(r, modes_lsb + 4 * i, 4, static_cast<uint64_t>(m.modes[bottom_blocks[i]]));
    set_field(r, coded_lsb + 4 + i, 1, (m.luma_nz >> bottom_blocks[i]) & 1);
  }
  for (int c = 0; c < 2; c++)
    for (int i = 0; i < 2; i++) {
      set_field(r, total_lsb + 10 * (1 - c) + 5 * i, 5, static_cast<uint64_t>(m.total_cac[c][2 + i]));
      set_field(r, coded_lsb + 2 * (1 - c) + i, 1, m.total_cac[c][2 + i] != 0);
    }
  set_field(r, coded_lsb + 8, 3, (m.total_dc != 0) | ((m.total_cdc[0] != 0) << 1) | ((m.total_cdc[1] != 0) << 2));
}

Record syn_record(const ModelMb& m) {
  Record r(64, 0);
  put_syn_fields(r, m, syn::kKind, syn::kT8, syn::kCbp, syn::kChromaMode, syn::kCrTotal, syn::kModes, syn::kCrCoded);
  set_field(r, syn::kField, 1, m.field);
  set_field(r, syn::kSlice, 17, static_cast<uint64_t>(m.slice));
  set_field(r, syn::kCabacOwn, 4, static_cast<uint64_t>(m.addr & 15));  // a marker in the CABAC fields
  set_field(r, syn::kCabacOwn + 100, 14, static_cast<uint64_t>(m.addr));
  return r;
}

// expected pair record: the bottom macroblock's, with the top macroblock's
// fields in the pair_top places
Record syn_pair_record(const ModelMb& top, const ModelMb& bottom) {
  Record r = syn_record(bottom);
  const int t = syn::kTopSyn;
  put_syn_fields(r, top, syn::kTopKind, t + 75, t + 69, t + 67, t + 27, t + 11, t);
  set_field(r, syn::kCabacTop, 4, static_cast<uint64_t>(top.addr & 15));
  set_field(r, syn::kCabacTop + 100, 14, static_cast<uint64_t>(top.addr));
  return r;
}

// macroblock of the motion store at decoding position k, in raster order of the frame
int store_index(int k, int width, bool mbaff, int field = 0) {
  if (field) return (2 * (k / width) + (field == 2)) * width + k % width;
  if (!mbaff) return k;
  int pair = k / 2;
  return (2 * (pair / width) + k % 2) * width + pair % width;
}

constexpr int kStoreBytes = 256;
constexpr int kColBytes = 160;

// Both entries of every frame macroblock pair that the picture reads, as a frame, an MBAFF
// frame or a field picture would have written them. A field picture writes the entry of its
// own parity only, which is taken to be the D_COLOC one, and the other entry is stale: an
// older frame, an older field pair of an MBAFF frame or the other field. The directed fill
// of field pictures makes every stale entry look like an MBAFF field macroblock.
void fill_colocated(hvu::Memory& mem, uint64_t base, const Picture& p) {
  if (p.col_fill == kColAsFound) return;
  enum { kFramePair, kFieldPair, kFieldPictures };
  const uint8_t structure[3] = {0, 2, 6};  // byte 136 [2:1] of each kind
  int pair_rows = p.field ? p.height : (p.height + 1) / 2;
  for (int row = 0; row < pair_rows; row++) {
    for (int x = 0; x < p.width; x++) {
      int kind = p.col_fill == kColMixed ? rnd(3) : p.col_fill == kColFieldPairs ? kFieldPair : kFieldPictures;
      Record entry[2];
      for (int half = 0; half < 2; half++) {
        entry[half].resize(kColBytes);
        for (auto& b : entry[half]) b = static_cast<uint8_t>(rng());
        entry[half][136] = static_cast<uint8_t>(structure[kind] | pct(25));
      }
      if (kind == kFieldPictures) {
        uint8_t stale = p.col_fill == kColFieldPictures ? structure[kFieldPair] : structure[rnd(3)];
        entry[p.col_bottom ? 0 : 1][136] = static_cast<uint8_t>(stale | pct(25));
      }
      for (int half = 0; half < 2; half++) {
        uint64_t at = base + kStoreBytes * static_cast<uint64_t>((2 * row + half) * p.width + x);
        for (int i = 0; i < kColBytes; i++) mem.write(at + i, entry[half][i]);
      }
    }
  }
}

// a bundle whose records are all written is due within the per-macroblock
// budget of the cycle bound
constexpr uint64_t kBundleWait = 5000;

// one producer and consumer pair, as the stage that owns the class behaves
struct ClassAgent {
  const char* name;
  int bytes;
  bool has_right;
  uint64_t region;  // byte offset of the class's row in the scratch, per macroblock of width
  bool has_left = false;
  int merge = 0;  // mbaff pair record: 0 the bottom record, 1 syntax, 2 unfiltered
  bool pair = false;  // mbaff pictures keep the top record of each pair beside the bottom one

  int width = 0, rows = 0, mbs = 0, lookahead = 0;
  const ModelPic* model = nullptr;
  Record top_rec;
  bool mbaff = false;
  bool late = false;
  uint64_t due_since = 0;
  int consumed = 0, produced = 0;
  bool prod_valid = false;
  Record prod_rec;
  std::vector<Record> unit_rec;  // record that stands for each unit (pair in mbaff)
  std::vector<Record> unit_top;  // top record of each pair of a pair class
  uint64_t top_checks = 0;       // non-zero top records compared
  uint64_t bundles = 0;

  void start(const Picture& p) {
    width = p.width;
    mbaff = p.mbaff;
    rows = p.mbaff ? p.height / 2 : p.height;
    mbs = p.width * p.height;
    lookahead = p.lookahead;
    late = p.late_records;
    model = merge ? p.model : nullptr;
    due_since = 0;
    consumed = produced = 0;
    prod_valid = false;
    unit_rec.assign(static_cast<size_t>(width * rows), Record(bytes, 0));
    unit_top.assign(static_cast<size_t>(width * rows), Record(bytes, 0));
  }

  bool keeps_top() const { return pair && mbaff; }

  void unit_of(int mb, int& x, int& y) const {
    int unit = mbaff ? mb / 2 : mb;
    x = unit % width;
    y = unit / width;
  }

  bool done() const { return consumed == mbs && produced == mbs; }

  int record_of(int x, int y) const {
    int unit = y * width + x;
    return mbaff ? 2 * unit + 1 : unit;
  }

  // newest record that the next bundle carries, -1 on the first row
  int newest_carried() const {
    int x, y;
    unit_of(consumed, x, y);
    if (y == 0) return -1;
    return record_of(has_right && x + 1 < width ? x + 1 : x, y - 1);
  }

  // first bundle that carries record k of a frame picture
  int first_carrier(int k) const { return k + width - (has_right && k % width != 0 ? 1 : 0); }

  // a record of macroblock k may be written once its bundle was taken. Late
  // records are held back until the consumer cannot go on without them.
  void make_record() {
    bool allowed = late ? produced < mbs && consumed >= std::min(mbs, first_carrier(produced)) : produced < consumed;
    if (!prod_valid && allowed && pct(60)) {
      if (model) {
        const ModelMb& m = model->mb[static_cast<size_t>(produced)];
        prod_rec = merge == 1 ? syn_record(m) : unf_record(m);
      } else {
        prod_rec.resize(bytes);
        for (auto& b : prod_rec) b = static_cast<uint8_t>(rng());
        // both macroblocks of a pair share slice and structure, kind_prev is left to hv_nbr
        int slice_lsb = merge == 1 ? syn::kSlice : unf::kSlice;
        int field_lsb = merge == 1 ? syn::kField : unf::kField;
        if (merge && mbaff && produced % 2 == 1) {
          set_field(prod_rec, slice_lsb, 17, get_field(top_rec, slice_lsb, 17));
          set_field(prod_rec, field_lsb, 1, get_field(top_rec, field_lsb, 1));
        }
        if (merge == 2) set_field(prod_rec, unf::kKindPrev, 4, 0);
      }
      prod_valid = true;
    }
  }

  bool may_take() const { return consumed < mbs && (late || consumed <= produced + lookahead); }

  void watch_bundle() {
    if (!may_take() || produced <= newest_carried()) {
      due_since = 0;
    } else if (due_since == 0) {
      due_since = hvu::g_cycle;
    } else {
      HVU_CHECK(hvu::g_cycle - due_since < kBundleWait, "%s bundle %d not delivered %llu cycles after its records",
                name, consumed, (unsigned long long)kBundleWait);
    }
  }

  // merged pair record of random records, field by field
  Record merged(const Record& top, const Record& bottom) const {
    Record r = bottom;
    if (merge == 1) {
      set_field(r, syn::kCabacTop, syn::kCabacBits, 0);
      for (int b = 0; b < syn::kCabacBits; b++) set_field(r, syn::kCabacTop + b, 1, get_field(top, syn::kCabacOwn + b, 1));
      for (int b = 0; b < 76; b++) set_field(r, syn::kTopSyn + b, 1, get_field(top, syn::kCrCoded + b, 1));
      set_field(r, syn::kTopKind, 4, get_field(top, syn::kKind, 4));
    } else {
      bool field = get_field(bottom, unf::kField, 1);
      set_field(r, unf::kKindPrev, 4, get_field(field ? top : bottom, unf::kKind, 4));
      if (field) {
        for (int k = 0; k < 16; k++) {
          r[static_cast<size_t>(unf::kLumaPrev / 8 + k)] = top[static_cast<size_t>(unf::kLumaLast / 8 + k)];
          r[static_cast<size_t>(unf::kChromaPrev / 8 + k)] = top[static_cast<size_t>(unf::kChromaLast / 8 + k)];
        }
      }
    }
    return r;
  }

  void record_taken() {
    int x, y;
    unit_of(produced, x, y);
    bool stands = !mbaff || (produced % 2 == 1);
    if (mbaff && !stands) top_rec = prod_rec;
    if (keeps_top() && !stands) unit_top[static_cast<size_t>(y * width + x)] = prod_rec;
    if (stands && model) {
      const ModelMb& top = model->mb[static_cast<size_t>(produced - 1)];
      const ModelMb& bottom = model->mb[static_cast<size_t>(produced)];
      unit_rec[static_cast<size_t>(y * width + x)] =
          merge == 1 ? syn_pair_record(top, bottom) : unf_pair_record(top, bottom);
    } else if (stands) {
      unit_rec[static_cast<size_t>(y * width + x)] = (mbaff && merge) ? merged(top_rec, prod_rec) : prod_rec;
    }
    produced++;
    prod_valid = false;
  }

  // top records of the pairs above, zero where the bottom one is unavailable and outside mbaff pictures
  void check_tops(const uint8_t* above_top, const uint8_t* right_top, const uint8_t* left_top) {
    int x, y;
    unit_of(consumed, x, y);
    Record zero(bytes, 0);
    const uint8_t* got[3] = {above_top, right_top, left_top};
    const char* what[3] = {"above", "above-right", "above-left"};
    const int dx[3] = {0, 1, -1};
    for (int k = 0; k < 3; k++) {
      if (!got[k]) continue;
      int cx = x + dx[k];
      bool want = keeps_top() && y > 0 && cx >= 0 && cx < width && (k == 0 || (k == 1 ? has_right : has_left));
      const Record& exp = want ? unit_top[static_cast<size_t>((y - 1) * width + cx)] : zero;
      HVU_CHECK(std::memcmp(got[k], exp.data(), bytes) == 0, "%s mb %d (x %d, y %d) %s top record differs", name,
                consumed, x, y, what[k]);
      top_checks += want;
    }
  }

  void check_bundle(bool above_avail, bool right_avail, const uint8_t* above, const uint8_t* right,
                    bool left_avail = false, const uint8_t* left = nullptr) {
    int x, y;
    unit_of(consumed, x, y);
    bool want_above = y > 0;
    bool want_right = has_right && y > 0 && x + 1 < width;
    bool want_left = has_left && y > 0 && x > 0;
    Record zero(bytes, 0);
    const Record& exp_above = want_above ? unit_rec[static_cast<size_t>((y - 1) * width + x)] : zero;
    const Record& exp_right = want_right ? unit_rec[static_cast<size_t>((y - 1) * width + x + 1)] : zero;
    const Record& exp_left = want_left ? unit_rec[static_cast<size_t>((y - 1) * width + x - 1)] : zero;
    if (has_left) {
      HVU_CHECK(left_avail == want_left, "%s mb %d above_left_avail %d", name, consumed, left_avail);
      HVU_CHECK(std::memcmp(left, exp_left.data(), bytes) == 0, "%s mb %d (x %d, y %d) above-left record differs",
                name, consumed, x, y);
    }
    HVU_CHECK(above_avail == want_above, "%s mb %d above_avail %d", name, consumed, above_avail);
    HVU_CHECK(std::memcmp(above, exp_above.data(), bytes) == 0, "%s mb %d (x %d, y %d) above record differs", name,
              consumed, x, y);
    if (has_right) {
      HVU_CHECK(right_avail == want_right, "%s mb %d above_right_avail %d", name, consumed, right_avail);
      HVU_CHECK(std::memcmp(right, exp_right.data(), bytes) == 0, "%s mb %d (x %d, y %d) above-right record differs",
                name, consumed, x, y);
    }
    consumed++;
    bundles++;
    due_since = 0;
  }
};

// hv_mvp's motion store records and the co-located records it takes
struct MotionAgent {
  int width = 0, mbs = 0, frame_mbs = 0, field = 0;
  bool mbaff = false, reference = false, colocated = false;
  uint64_t store_base = 0, col_base = 0;
  int stored = 0, col_taken = 0;
  bool store_valid = false;
  Record store_rec;
  std::vector<Record> written;  // expected entry per macroblock in raster order
  std::vector<Record> col_expect;  // per macroblock in decoding order
  uint64_t stores = 0, cols = 0;

  void start(const Picture& p, uint64_t store_motion, uint64_t col_motion, const hvu::Memory& mem) {
    width = p.width;
    mbs = p.width * p.height;
    field = p.field;
    frame_mbs = field ? 2 * mbs : mbs;
    mbaff = p.mbaff;
    reference = p.reference;
    colocated = p.colocated;
    store_base = store_motion;
    col_base = col_motion;
    stored = col_taken = 0;
    store_valid = false;
    written.assign(static_cast<size_t>(frame_mbs), Record());
    for (int m = 0; m < frame_mbs; m++) {
      Record& r = written[static_cast<size_t>(m)];
      r.resize(kStoreBytes);
      for (int i = 0; i < kStoreBytes; i++) r[i] = mem.read(store_base + kStoreBytes * static_cast<uint64_t>(m) + i);
    }
    col_expect.assign(static_cast<size_t>(mbs), Record(kStoreBytes, 0));
    auto entry_bytes = [&](int m) {
      Record r(kStoreBytes, 0);
      for (int i = 0; i < kColBytes; i++) r[i] = mem.read(col_base + kStoreBytes * static_cast<uint64_t>(m) + i);
      return r;
    };
    col_case.assign(static_cast<size_t>(mbs), -1);
    col_mixed.assign(static_cast<size_t>(mbs), false);
    col_stale.assign(static_cast<size_t>(mbs), false);
    col_parity.assign(static_cast<size_t>(mbs), 0);
    for (int k = 0; k < mbs; k++) {
      Record& out = col_expect[static_cast<size_t>(k)];
      int& pair_case = col_case[static_cast<size_t>(k)];
      if (!p.interlaced || p.mbaff) {
        out = entry_bytes(store_index(k, width, mbaff));
        continue;
      }
      // both entries of the frame macroblock pair, kept or combined by the structures that meet
      int x = k % width, y = k / width;
      int pair_row = field ? y : y / 2;
      Record upper = entry_bytes(2 * pair_row * width + x), lower = entry_bytes((2 * pair_row + 1) * width + x);
      // A field picture decides by the entry of the co-located parity, because the other one can
      // be stale. A field picture's entry is kept, and over a field pair of a frame the entry of
      // the current parity is taken. The entries are random, so they often differ.
      const Record& named = field && p.col_bottom ? lower : upper;
      const Record& own = field == 2 ? lower : upper;
      bool col_field = named[136] & 2;
      bool col_field_pic = named[136] & 4;
      col_mixed[static_cast<size_t>(k)] = field && p.col_bottom && ((upper[136] ^ lower[136]) & 2);
      if (field && col_field_pic) {
        out = named;
        pair_case = 0;
        col_stale[static_cast<size_t>(k)] = &own != &named && (own[136] & 6) == 2;
      } else if (field && col_field) {
        out = own;
        pair_case = 4;
        col_parity[static_cast<size_t>(k)] = (&own == &named ? 1 : 2) * (upper != lower);
      } else if (!field && !col_field) {
        out = (y & 1) ? lower : upper;
        pair_case = 1;
      } else {
        pair_case = field ? 2 : 3;
        out.assign(kStoreBytes, 0);
        out[136] = static_cast<uint8_t>((named[136] & 2) | (upper[136] & lower[136] & 1));
        for (int q = 0; q < 4; q++) {
          int from = field ? q : 2 * (y & 1) + q % 2;
          const Record& src = q >= 2 ? lower : upper;
          for (int l = 0; l < 2; l++) {
            std::memcpy(&out[64 * l + 16 * q], &src[64 * l + 16 * from], 16);
            out[128 + 4 * l + q] = src[128 + 4 * l + from];
            out[140 + 4 * l + q] = src[140 + 4 * l + from];
          }
        }
      }
    }
  }
  // co-located pairs checked: field over a field picture, frame over frame, field over frame,
  // frame over field, field over a field pair of a frame
  std::vector<int> col_case;
  std::vector<bool> col_mixed;
  std::vector<bool> col_stale;
  std::vector<int> col_parity;  // field pair of a frame: 1 D_COLOC names the current parity, 2 the other
  uint64_t pair_cases[5] = {0, 0, 0, 0, 0};
  uint64_t mixed_pairs = 0;  // bottom co-located field under an upper entry of the other structure
  uint64_t stale_pairs = 0;  // field picture's entry beside a stale one of the current parity
  uint64_t same_parity = 0, other_parity = 0;  // field pairs of a frame with entries that differ

  bool done() const { return stored == mbs && (!colocated || col_taken == mbs); }

  void make_store(bool last_allowed) {
    if (!store_valid && stored < mbs && (last_allowed || stored + 1 < mbs) && pct(40)) {
      store_rec.resize(kStoreBytes);
      for (auto& b : store_rec) b = static_cast<uint8_t>(rng());
      store_valid = true;
    }
  }

  void store_taken() {
    if (reference) written[static_cast<size_t>(store_index(stored, width, mbaff, field))] = store_rec;
    stored++;
    stores++;
    store_valid = false;
  }

  void check_col(const uint8_t* rec) {
    HVU_CHECK(colocated, "co-located record in a picture without one");
    HVU_CHECK(col_taken < mbs, "co-located record beyond the picture");
    if (!colocated || col_taken >= mbs) return;
    HVU_CHECK(std::memcmp(rec, col_expect[static_cast<size_t>(col_taken)].data(), kStoreBytes) == 0,
              "co-located record %d differs", col_taken);
    int pair_case = col_case[static_cast<size_t>(col_taken)];
    if (pair_case >= 0) pair_cases[pair_case]++;
    if (col_mixed[static_cast<size_t>(col_taken)]) mixed_pairs++;
    if (col_stale[static_cast<size_t>(col_taken)]) stale_pairs++;
    same_parity += col_parity[static_cast<size_t>(col_taken)] == 1;
    other_parity += col_parity[static_cast<size_t>(col_taken)] == 2;
    col_taken++;
    cols++;
  }

  void check_memory(const hvu::Memory& mem, size_t pi) const {
    for (int m = 0; m < frame_mbs; m++) {
      uint64_t entry = store_base + kStoreBytes * static_cast<uint64_t>(m);
      bool same = true;
      for (int i = 0; i < kStoreBytes; i++) same = same && mem.read(entry + i) == written[static_cast<size_t>(m)][i];
      HVU_CHECK(same, "picture %zu: motion store entry %d at 0x%llx differs", pi, m, (unsigned long long)entry);
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  uint64_t seed = 1;
  const char* arg = ctx->commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = std::strtoull(arg + 6, nullptr, 0);
  rng.seed(seed);

  auto top = std::make_unique<Vhv_nbr_tb>(ctx.get());
  const int bus_bytes = static_cast<int>(sizeof(top->rdata) >= 16 ? 16 : 8);

  hvu::AxiSlaveCfg scfg;
  scfg.bus_bytes = bus_bytes;
  scfg.num_rd_ids = 5;
  scfg.num_wr_ids = 3;
  scfg.rd_error_pct = 2;  // read errors still return data
  scfg.wr_error_pct = 0;  // a failed write would leave stale context behind
  auto slave = std::make_unique<hvu::AxiSlave>(scfg, seed * 13 + 5);
  hvu::AxiSlave::Pins pins;

  ClassAgent agents[4] = {
      {"syn", 64, true, 640, false, 1},
      {"unf", 128, true, 512, false, 2},
      {"flt", 256, false, 0, false, 0, true},
      {"mot", 64, true, 704, true, 0, true},
  };
  MotionAgent motion;

  // pictures: the 48-pixel-wide ones put the above-right record two
  // macroblocks behind the consumer
  std::vector<Picture> pics = {
      {3, 3, false, 1},
      {3, 5, false, 0, false, true, false},
      {20, 4, false, 3},
      {3, 5, false, 1},
      {1, 3, false, 0},
      {2, 4, false, 0, false, false, true},
      {3, 4, true, 2},
      {20, 4, true, 6},
      {20, 4, false, 0},
      {5, 3, false, 0, true},
      {256, 3, false, 2},
      {3, 6, false, 0},
      {7, 4, false, 1},
      {256, 2, true, 3},
      {3, 4, false, 0, true},
      // field pictures and interlaced frames, with the co-located pair read around them
      {5, 3, false, 1, false, true, true, 1, true, false},
      {5, 3, false, 0, false, true, true, 2, true, true},
      {4, 6, false, 1, false, true, true, 0, true, false},
      {7, 2, false, 2, false, true, true, 2, true, false},
      {256, 1, false, 0, false, true, true, 1, true, true},
      // field pictures over field pairs of MBAFF frames, D_COLOC naming the current parity and
      // the other one, and over field pictures beside stale entries of the current parity
      {6, 2, false, 1, false, true, true, 1, true, false, kColFieldPairs},
      {6, 2, false, 0, false, true, true, 1, true, true, kColFieldPairs},
      {5, 3, false, 2, false, true, true, 2, true, true, kColFieldPairs},
      {5, 3, false, 1, false, true, true, 2, true, false, kColFieldPairs},
      {4, 2, false, 0, false, true, true, 1, true, true, kColFieldPictures},
      {4, 2, false, 1, false, true, true, 2, true, false, kColFieldPictures},
      // the same structures mixed at random, with a random parity and D_COLOC
      {7, 3, false, 1, false, true, true, 1 + rnd(2), true, pct(50), kColMixed},
      {9, 2, false, 0, false, true, true, 1 + rnd(2), true, pct(50), kColMixed},
      {3, 4, false, 2, false, true, true, 1 + rnd(2), true, pct(50), kColMixed},
      {6, 4, false, 1, false, true, true, 0, true, false, kColMixed},
  };
  // an engine reset cuts one picture short, a reset another, and one picture
  // starts while the previous one still has writes unanswered
  const size_t cut_pic = 2;
  const size_t reset_pic = 8;
  const size_t early_pic = 11;

  // mbaff pictures of reference model decodes, two from each clip
  std::vector<std::vector<ModelPic>> model_clips;
  for (int i = 1; i < argc; i++) {
    std::string a = argv[i];
    if (a.rfind("+mbdata=", 0) != 0) continue;
    model_clips.push_back(mbaff_data::load_model_pictures(a.substr(8)));
    HVU_CHECK(!model_clips.back().empty(), "no pictures in %s", a.c_str() + 8);
  }
  int model_pics = 0, model_narrow = 0, model_wide = 0, field_under_frame = 0, frame_under_field = 0;
  for (const auto& clip : model_clips) {
    int taken = 0;
    for (const ModelPic& mp : clip) {
      if (mp.structure != 3 || taken == 2) continue;
      HVU_CHECK(static_cast<int>(mp.mb.size()) == mp.mbs, "%s picture %d is short", mp.clip.c_str(), mp.seq);
      if (static_cast<int>(mp.mb.size()) != mp.mbs) continue;
      Picture p{mp.width, mp.mbs / mp.width, true, 1 + rnd(3)};
      p.model = &mp;
      pics.push_back(p);
      taken++;
      model_pics++;
      model_narrow += mp.width == 3;
      model_wide += mp.width == 11;
      for (int pair = mp.width; pair < mp.mbs / 2; pair++) {
        bool field = mp.mb[static_cast<size_t>(2 * pair)].field;
        bool above_field = mp.mb[static_cast<size_t>(2 * (pair - mp.width))].field;
        field_under_frame += field && !above_field;
        frame_under_field += !field && above_field;
      }
    }
  }

  uint64_t dpb_base = 0x2345600000ull + (static_cast<uint64_t>(rnd(256)) << 12);
  uint64_t fence_errors = 0;
  uint64_t col_errors = 0;
  uint64_t cycle_limit = 3000000;
  uint64_t cuts = 0, resets = 0, early_starts = 0;
  std::function<void()> deferred;

  auto tick = [&](bool in_reset) {
    top->rst_n = !in_reset;
    slave->drive(pins);
    hvu::axi_apply(top.get(), pins, bus_bytes);
    top->clk = 0;
    top->eval();
    hvu::axi_sample(top.get(), pins, bus_bytes);
    slave->update(pins, in_reset);
    fence_errors += top->fence_error;
    col_errors += top->col_rd_error;
    top->clk = 1;
    top->eval();
    hvu::g_cycle++;
  };

  // a jpeg or mpeg-2 picture: every bundle of every class at once, unavailable and empty, every
  // write and store record taken, no co-located record and no memory traffic. An mpeg-2 picture
  // offers no motion bundle, and its producer writes no motion record. A field picture (structure
  // 1 or 2) has height rows of the 2 * height of the frame.
  uint64_t jpeg_bundles = 0, jpeg_writes = 0, m2_bundles = 0, m2_writes = 0;
  int jpeg_pics = 0, jpeg_cuts = 0, m2_pics = 0, m2_fields = 0, m2_cuts = 0;
  std::function<void()> quiet;
  auto run_no_row = [&](bool mpeg2, int width, int height, int structure, bool engine_cut) {
    const int mbs = width * height;
    const char* name = mpeg2 ? "mpeg-2" : "jpeg";
    top->jpeg = !mpeg2;
    top->mpeg2 = mpeg2;
    top->width_mbs = width;
    top->height_mbs = structure ? 2 * height : height;
    top->pic_mbs = mbs;
    top->mbaff = 0;
    top->structure = structure;
    top->interlaced = mpeg2 && (structure != 0 || pct(50));
    top->col_bottom = 0;
    // the h.264 fields that would cause traffic are set, and hv_nbr must ignore them
    top->is_reference = 1;
    top->col_valid = 1;
    top->scratch = dpb_base;
    top->motion = dpb_base;
    top->pic_start = 1;
    tick(false);
    top->pic_start = 0;
    const uint64_t rd0 = slave->rd_bursts, wr0 = slave->wr_bursts;
    const uint64_t start = hvu::g_cycle;
    int taken[4] = {0, 0, 0, 0}, written[4] = {0, 0, 0, 0}, stores = 0;
    // one record per picture, so a valid held until taken keeps its payload
    Record rec(256), zero(256, 0);
    for (auto& b : rec) b = static_cast<uint8_t>(rng());
    bool pending[4] = {false, false, false, false}, store_pending = false;
    const int class_mbs[4] = {mbs, mbs, mbs, mpeg2 ? 0 : mbs};
    while (!hvu::g_failed) {
      bool done = stores == mbs;
      for (int c = 0; c < 4; c++) done = done && taken[c] == class_mbs[c] && written[c] == class_mbs[c];
      if (done) break;
      if (engine_cut && taken[0] >= mbs / 2) break;
      HVU_CHECK(hvu::g_cycle - start < 100000, "%s picture %dx%d timed out", name, width, height);

      bool ready[4], wr[4];
      for (int c = 0; c < 4; c++) {
        ready[c] = pct(60);
        wr[c] = pending[c] || (written[c] < class_mbs[c] && pct(60));
      }
      bool store = store_pending || (stores < mbs && pct(60));
      top->syn_wr_valid = wr[0];
      top->unf_wr_valid = wr[1];
      top->flt_wr_valid = wr[2];
      top->mot_wr_valid = wr[3];
      hvu::put_bytes(top->syn_wr, 0, rec.data(), 64);
      // the producer of the unfiltered class leaves kind_prev zero, so its record is kept empty
      hvu::put_bytes(top->unf_wr, 0, zero.data(), 128);
      hvu::put_bytes(top->flt_wr, 0, rec.data(), 256);
      hvu::put_bytes(top->mot_wr, 0, rec.data(), 64);
      top->store_valid = store;
      hvu::put_bytes(top->store, 0, rec.data(), kStoreBytes);
      top->syn_up_ready = ready[0];
      top->unf_up_ready = ready[1];
      top->flt_up_ready = ready[2];
      top->mot_up_ready = ready[3];
      top->col_out_ready = 1;

      slave->drive(pins);
      hvu::axi_apply(top.get(), pins, bus_bytes);
      top->rst_n = 1;
      top->clk = 0;
      top->eval();
      hvu::axi_sample(top.get(), pins, bus_bytes);

      // from the second cycle after the start every class answers at once
      bool settled = hvu::g_cycle > start;
      const bool up_valid[4] = {static_cast<bool>(top->syn_up_valid), static_cast<bool>(top->unf_up_valid),
                                static_cast<bool>(top->flt_up_valid), static_cast<bool>(top->mot_up_valid)};
      const bool wr_ready[4] = {static_cast<bool>(top->syn_wr_ready), static_cast<bool>(top->unf_wr_ready),
                                static_cast<bool>(top->flt_wr_ready), static_cast<bool>(top->mot_wr_ready)};
      for (int c = 0; c < 4; c++) {
        if (settled) {
          HVU_CHECK(up_valid[c] == (taken[c] < class_mbs[c]), "%s class %d: bundle %d of %d valid %d", name, c,
                    taken[c], class_mbs[c], up_valid[c]);
          HVU_CHECK(wr_ready[c], "%s class %d: write %d not taken at once", name, c, written[c]);
        } else {
          HVU_CHECK(!up_valid[c], "%s class %d: bundle in the cycle after the start", name, c);
        }
      }
      uint8_t buf[6][256];
      bool empty = top->syn_up_avail == 0 && top->unf_up_avail == 0 && top->flt_up_avail == 0 &&
                   top->mot_up_avail == 0;
      hvu::get_bytes(top->syn_up_above, 0, buf[0], 64);
      hvu::get_bytes(top->syn_up_right, 0, buf[1], 64);
      for (int i = 0; i < 64; i++) empty = empty && buf[0][i] == 0 && buf[1][i] == 0;
      hvu::get_bytes(top->unf_up_above, 0, buf[0], 128);
      hvu::get_bytes(top->unf_up_right, 0, buf[1], 128);
      for (int i = 0; i < 128; i++) empty = empty && buf[0][i] == 0 && buf[1][i] == 0;
      hvu::get_bytes(top->flt_up_above, 0, buf[0], 256);
      hvu::get_bytes(top->flt_up_above_top, 0, buf[1], 256);
      for (int i = 0; i < 256; i++) empty = empty && buf[0][i] == 0 && buf[1][i] == 0;
      hvu::get_bytes(top->mot_up_above, 0, buf[0], 64);
      hvu::get_bytes(top->mot_up_right, 0, buf[1], 64);
      hvu::get_bytes(top->mot_up_left, 0, buf[2], 64);
      hvu::get_bytes(top->mot_up_above_top, 0, buf[3], 64);
      hvu::get_bytes(top->mot_up_right_top, 0, buf[4], 64);
      hvu::get_bytes(top->mot_up_left_top, 0, buf[5], 64);
      for (int k = 0; k < 6; k++) {
        for (int i = 0; i < 64; i++) empty = empty && buf[k][i] == 0;
      }
      HVU_CHECK(empty, "%s picture: a bundle holds an available or non-zero neighbour", name);
      HVU_CHECK(!top->col_out_valid, "%s picture: co-located record", name);
      HVU_CHECK(!top->arvalid && !top->awvalid, "%s picture: memory request", name);
      for (int c = 0; c < 4; c++) {
        if (up_valid[c] && ready[c]) {
          taken[c]++;
          (mpeg2 ? m2_bundles : jpeg_bundles)++;
        }
        if (wr[c] && wr_ready[c]) {
          written[c]++;
          (mpeg2 ? m2_writes : jpeg_writes)++;
        }
        pending[c] = wr[c] && !wr_ready[c];
      }
      if (store && top->store_ready) stores++;
      store_pending = store && !top->store_ready;

      slave->update(pins, false);
      fence_errors += top->fence_error;
      top->clk = 1;
      top->eval();
      hvu::g_cycle++;
    }
    quiet();
    // the motion class stays silent for the rest of an mpeg-2 picture too
    if (mpeg2 && !engine_cut) {
      for (int i = 0; i < 20; i++) {
        HVU_CHECK(!top->mot_up_valid, "mpeg-2 picture: motion bundle after the last macroblock");
        tick(false);
      }
    }
    if (engine_cut) {
      (mpeg2 ? m2_cuts : jpeg_cuts)++;
      top->drain = 1;
      tick(false);
      HVU_CHECK(top->mif_idle, "%s picture: memory side busy at the engine reset", name);
      top->eng_clear = 1;
      tick(false);
      top->eng_clear = 0;
      top->drain = 0;
    }
    for (int i = 0; i < 4; i++) tick(false);
    HVU_CHECK(top->nbr_idle && top->mif_idle, "hv_nbr not idle after a %s picture", name);
    HVU_CHECK(slave->rd_bursts == rd0 && slave->wr_bursts == wr0, "%s picture: %llu reads and %llu writes", name,
              (unsigned long long)(slave->rd_bursts - rd0), (unsigned long long)(slave->wr_bursts - wr0));
    top->jpeg = 0;
    top->mpeg2 = 0;
    (mpeg2 ? m2_pics : jpeg_pics)++;
    m2_fields += mpeg2 && structure != 0;
    static const char* const kStructure[3] = {"", " top field", " bottom field"};
    std::printf("%s picture %dx%d%s%s: %d bundles per class, %d motion bundles, %llu cycles\n", name, width, height,
                kStructure[structure], engine_cut ? " cut by an engine reset" : "", taken[0], taken[3],
                (unsigned long long)(hvu::g_cycle - start));
  };

  auto quiet_inputs = [&]() {
    top->syn_wr_valid = 0;
    top->unf_wr_valid = 0;
    top->flt_wr_valid = 0;
    top->mot_wr_valid = 0;
    top->store_valid = 0;
    top->syn_up_ready = 0;
    top->unf_up_ready = 0;
    top->flt_up_ready = 0;
    top->mot_up_ready = 0;
    top->col_out_ready = 0;
  };

  quiet = quiet_inputs;
  quiet_inputs();
  top->jpeg = 0;
  top->mpeg2 = 0;
  top->pic_start = 0;
  top->eng_clear = 0;
  top->drain = 0;
  for (int i = 0; i < 5; i++) tick(true);

  for (size_t pi = 0; pi < pics.size() && !hvu::g_failed; pi++) {
    const Picture& p = pics[pi];
    // jpeg and mpeg-2 pictures between h.264 ones, whose row scratch must come through unchanged
    if (pi == 4) run_no_row(false, 3, 3, 0, false);
    if (pi == 6) run_no_row(true, 5, 4, 0, false);
    if (pi == 9) run_no_row(true, 1, 3, 0, false);
    if (pi == 13) {
      run_no_row(false, 40, 5, 0, false);
      run_no_row(true, 45, 2, 1, false);
      run_no_row(true, 45, 2, 2, false);
    }
    if (pi == 14) run_no_row(false, 7, 6, 0, true);
    if (pi == 16) run_no_row(true, 6, 3, 2, false);
    if (pi == 18) run_no_row(true, 8, 4, 1, true);
    if (pi == 20) run_no_row(true, 256, 2, 0, false);
    // stream size at least the picture, odd macroblock counts give a
    // scratch and motion store that are only 128-byte aligned
    int stream_w = p.width + rnd(2);
    int stream_h = (p.field ? 2 * p.height : p.height) + rnd(3);
    if ((stream_w * stream_h) % 2 == 0) stream_w++;
    uint64_t n = static_cast<uint64_t>(stream_w) * stream_h;
    uint64_t scratch = dpb_base + 640 * n;
    uint64_t store_motion = dpb_base + 384 * n;
    uint64_t dpb_bytes = 640 * n + 832 * static_cast<uint64_t>(stream_w);
    int col_dpb = 1 + rnd(16);
    uint64_t col_dpb_base = dpb_base + 0x40000000ull + (static_cast<uint64_t>(rnd(4096)) << 8);
    uint64_t col_motion = col_dpb_base + 384 * n;

    top->width_mbs = p.width;
    top->height_mbs = p.field ? 2 * p.height : p.height;
    top->pic_mbs = p.width * p.height;
    top->mbaff = p.mbaff;
    top->structure = p.field;
    top->interlaced = p.interlaced;
    top->col_bottom = p.col_bottom;
    top->scratch = scratch;
    top->motion = store_motion;
    top->fence_base = dpb_base;
    top->fence_size = dpb_bytes;
    top->is_reference = p.reference;
    top->col_valid = p.colocated;
    top->col_dpb = col_dpb;
    top->col_dpb_base = col_dpb_base;
    for (auto& a : agents) a.start(p);
    fill_colocated(slave->mem, col_motion, p);
    motion.start(p, store_motion, col_motion, slave->mem);

    top->pic_start = 1;
    tick(false);
    top->pic_start = 0;

    uint64_t start = hvu::g_cycle;
    uint64_t cut_at = (pi == cut_pic || pi == reset_pic) ? start + 1500 + rnd(1000) : ~0ull;
    bool cut = false;
    while (!hvu::g_failed) {
      bool all_done = motion.done();
      for (auto& a : agents) all_done = all_done && a.done();
      if (all_done) break;
      if (hvu::g_cycle >= cut_at) {
        cut = true;
        break;
      }
      HVU_CHECK(hvu::g_cycle - start < cycle_limit, "picture %zu timed out", pi);

      // drive producers and consumers
      bool ready[4];
      for (int c = 0; c < 4; c++) {
        agents[c].watch_bundle();
        agents[c].make_record();
        ready[c] = agents[c].may_take() && pct(70);
      }
      // before an early start the last store record comes last of all, so
      // its write is still unanswered when the next picture starts
      bool others_done = !motion.colocated || motion.col_taken == motion.mbs;
      for (auto& a : agents) others_done = others_done && a.done();
      motion.make_store(pi + 1 != early_pic || others_done);
      bool col_ready = pct(60);
      top->syn_wr_valid = agents[0].prod_valid;
      top->unf_wr_valid = agents[1].prod_valid;
      top->flt_wr_valid = agents[2].prod_valid;
      top->mot_wr_valid = agents[3].prod_valid;
      top->store_valid = motion.store_valid;
      if (agents[0].prod_valid) hvu::put_bytes(top->syn_wr, 0, agents[0].prod_rec.data(), 64);
      if (agents[1].prod_valid) hvu::put_bytes(top->unf_wr, 0, agents[1].prod_rec.data(), 128);
      if (agents[2].prod_valid) hvu::put_bytes(top->flt_wr, 0, agents[2].prod_rec.data(), 256);
      if (agents[3].prod_valid) hvu::put_bytes(top->mot_wr, 0, agents[3].prod_rec.data(), 64);
      if (motion.store_valid) hvu::put_bytes(top->store, 0, motion.store_rec.data(), kStoreBytes);
      top->syn_up_ready = ready[0];
      top->unf_up_ready = ready[1];
      top->flt_up_ready = ready[2];
      top->mot_up_ready = ready[3];
      top->col_out_ready = col_ready;

      slave->drive(pins);
      hvu::axi_apply(top.get(), pins, bus_bytes);
      top->rst_n = 1;
      top->clk = 0;
      top->eval();
      hvu::axi_sample(top.get(), pins, bus_bytes);

      // handshakes
      uint8_t above[256], right[256], left[256], above_top[256], right_top[256], left_top[256], col[kStoreBytes];
      if (top->syn_up_valid) {
        HVU_CHECK(agents[0].consumed < agents[0].mbs, "syn bundle beyond the picture");
        if (ready[0]) {
          hvu::get_bytes(top->syn_up_above, 0, above, 64);
          hvu::get_bytes(top->syn_up_right, 0, right, 64);
          agents[0].check_bundle(top->syn_up_avail & 2, top->syn_up_avail & 1, above, right);
        }
      }
      if (top->unf_up_valid) {
        HVU_CHECK(agents[1].consumed < agents[1].mbs, "unf bundle beyond the picture");
        if (ready[1]) {
          hvu::get_bytes(top->unf_up_above, 0, above, 128);
          hvu::get_bytes(top->unf_up_right, 0, right, 128);
          agents[1].check_bundle(top->unf_up_avail & 2, top->unf_up_avail & 1, above, right);
        }
      }
      if (top->flt_up_valid) {
        HVU_CHECK(agents[2].consumed < agents[2].mbs, "flt bundle beyond the picture");
        if (ready[2]) {
          hvu::get_bytes(top->flt_up_above, 0, above, 256);
          hvu::get_bytes(top->flt_up_above_top, 0, above_top, 256);
          agents[2].check_tops(above_top, nullptr, nullptr);
          agents[2].check_bundle(top->flt_up_avail, false, above, right);
        }
      }
      if (top->mot_up_valid) {
        HVU_CHECK(agents[3].consumed < agents[3].mbs, "mot bundle beyond the picture");
        if (ready[3]) {
          hvu::get_bytes(top->mot_up_above, 0, above, 64);
          hvu::get_bytes(top->mot_up_right, 0, right, 64);
          hvu::get_bytes(top->mot_up_left, 0, left, 64);
          hvu::get_bytes(top->mot_up_above_top, 0, above_top, 64);
          hvu::get_bytes(top->mot_up_right_top, 0, right_top, 64);
          hvu::get_bytes(top->mot_up_left_top, 0, left_top, 64);
          agents[3].check_tops(above_top, right_top, left_top);
          agents[3].check_bundle(top->mot_up_avail & 4, top->mot_up_avail & 2, above, right, top->mot_up_avail & 1,
                                 left);
        }
      }
      if (top->col_out_valid && col_ready) {
        hvu::get_bytes(top->col_out, 0, col, kStoreBytes);
        motion.check_col(col);
      }
      for (int c = 0; c < 4; c++) {
        bool taken = (c == 0)   ? top->syn_wr_ready
                     : (c == 1) ? top->unf_wr_ready
                     : (c == 2) ? top->flt_wr_ready
                                : top->mot_wr_ready;
        if (agents[c].prod_valid && taken) agents[c].record_taken();
      }
      if (motion.store_valid && top->store_ready) motion.store_taken();

      slave->update(pins, false);
      fence_errors += top->fence_error;
      col_errors += top->col_rd_error;
      top->clk = 1;
      top->eval();
      hvu::g_cycle++;
    }

    top->syn_up_ready = 0;
    top->unf_up_ready = 0;
    top->flt_up_ready = 0;
    top->mot_up_ready = 0;
    top->col_out_ready = 0;

    if (cut && pi == reset_pic) {
      quiet_inputs();
      // reset in mid-traffic: the block and the memory side are reset
      // together, and memory keeps what was written
      resets++;
      for (int i = 0; i < 4; i++) tick(true);
      auto fresh = std::make_unique<hvu::AxiSlave>(scfg, seed * 17 + pi);
      fresh->mem = slave->mem;
      slave = std::move(fresh);
      for (int i = 0; i < 4; i++) tick(true);
      tick(false);
      HVU_CHECK(top->nbr_idle && top->mif_idle, "hv_nbr not idle after reset");
      std::printf("picture %zu (%dx%d) cut after %d/%d/%d/%d bundles by a reset\n", pi, p.width, p.height,
                  agents[0].consumed, agents[1].consumed, agents[2].consumed, agents[3].consumed);
      continue;
    }

    if (cut) {
      // engine reset: the memory side drains while the stages hold what they
      // present, then everything is cleared
      cuts++;
      top->drain = 1;
      uint64_t t0 = hvu::g_cycle;
      while (!top->mif_idle && !hvu::g_failed) {
        tick(false);
        HVU_CHECK(hvu::g_cycle - t0 < 20000, "drain did not reach idle");
      }
      quiet_inputs();
      top->eng_clear = 1;
      tick(false);
      top->eng_clear = 0;
      top->drain = 0;
      tick(false);
      HVU_CHECK(top->nbr_idle, "hv_nbr not idle after the clear");
      std::printf("picture %zu (%dx%d) cut after %d/%d/%d/%d bundles by an engine reset\n", pi, p.width, p.height,
                  agents[0].consumed, agents[1].consumed, agents[2].consumed, agents[3].consumed);
      continue;
    }

    quiet_inputs();
    uint64_t t0 = hvu::g_cycle;
    bool early = (pi + 1 == early_pic);
    if (early) {
      // every request and data beat has gone out, responses may still be due
      int calm = 0;
      while (calm < 8 && !hvu::g_failed) {
        tick(false);
        calm = (top->awvalid || top->wvalid || top->arvalid) ? 0 : calm + 1;
        HVU_CHECK(hvu::g_cycle - t0 < 20000, "picture %zu: requests still going out", pi);
      }
      if (slave->busy()) early_starts++;
      std::printf("picture %zu: %dx%d next picture starts with %s\n", pi, p.width, p.height,
                  slave->busy() ? "responses outstanding" : "nothing outstanding");
    } else {
      // the picture ends with every write answered, the previous one's as well
      while (!(top->nbr_idle && top->mif_idle) && !hvu::g_failed) {
        tick(false);
        HVU_CHECK(hvu::g_cycle - t0 < 20000, "picture %zu: no idle after the last record", pi);
      }
      HVU_CHECK(!slave->busy(), "slave busy after idle");
    }

    // the layout is checked once the writes have landed, which an early
    // start lets happen during the next picture. No later picture writes
    // these buffers, so the expected contents stay valid until then.
    std::vector<ClassAgent> rows_written(std::begin(agents), std::end(agents));
    auto check = [rows_written, motion, p, pi, scratch, &slave]() {
      int rows = p.mbaff ? p.height / 2 : p.height;
      if (rows >= 2) {
        for (auto& a : rows_written) {
          uint64_t region = scratch + a.region * static_cast<uint64_t>(p.width);
          // a pair class places the top record of a pair just before the bottom one
          bool tops = a.pair && p.mbaff;
          for (int x = 0; x < p.width; x++) {
            for (int half = tops ? 0 : 1; half < 2; half++) {
              size_t unit = static_cast<size_t>((rows - 2) * p.width + x);
              const Record& r = half ? a.unit_rec[unit] : a.unit_top[unit];
              uint64_t slot = tops ? 2 * static_cast<uint64_t>(x) + half : static_cast<uint64_t>(x);
              uint64_t addr = region + static_cast<uint64_t>(a.bytes) * slot;
              bool same = true;
              for (int i = 0; i < a.bytes; i++) same = same && slave->mem.read(addr + i) == r[i];
              HVU_CHECK(same, "picture %zu: %s %s record of column %d is not at 0x%llx", pi, a.name,
                        half ? "bottom" : "top", x, (unsigned long long)addr);
            }
          }
        }
      }
      motion.check_memory(slave->mem, pi);
    };
    if (deferred) {
      deferred();
      deferred = nullptr;
    }
    if (early) {
      deferred = check;
    } else {
      check();
    }
    std::printf("picture %zu: %dx%d%s%s%s scratch 0x%llx, %llu cycles\n", pi, p.width, p.height,
                p.mbaff ? " mbaff" : "", p.reference ? " reference" : "", p.colocated ? " co-located" : "",
                (unsigned long long)scratch, (unsigned long long)(hvu::g_cycle - start));
    dpb_base += (dpb_bytes + 0xfff) & ~0xfffull;
  }
  top->final();

  HVU_CHECK(!deferred, "a picture's memory was never checked");
  if (!model_clips.empty()) {
    HVU_CHECK(model_narrow > 0 && model_wide > 0, "model pictures not both 48 and 176 wide");
    HVU_CHECK(field_under_frame > 0 && frame_under_field > 0, "model pictures lack a field pair below a frame pair "
              "or the reverse");
    std::printf("%d mbaff pictures of the reference model, %d field pairs below frame pairs, %d frame pairs below "
                "field pairs\n",
                model_pics, field_under_frame, frame_under_field);
  }
  HVU_CHECK(agents[2].top_checks > 0 && agents[3].top_checks > 0, "no top record of a pair above was checked");
  std::printf("top records of the pairs above checked: %llu filtered, %llu motion\n",
              (unsigned long long)agents[2].top_checks, (unsigned long long)agents[3].top_checks);
  HVU_CHECK(early_starts == 1, "no picture started with responses outstanding");
  HVU_CHECK(jpeg_pics == 3 && jpeg_cuts == 1 && jpeg_bundles > 0 && jpeg_writes > 0, "jpeg pictures did not run");
  HVU_CHECK(m2_pics == 7 && m2_fields == 4 && m2_cuts == 1 && m2_bundles > 0 && m2_writes > 0,
            "mpeg-2 pictures did not run");
  HVU_CHECK(fence_errors == 0, "%llu fence errors", (unsigned long long)fence_errors);
  HVU_CHECK(cuts == 1, "the engine reset case did not run");
  HVU_CHECK(resets == 1, "the reset case did not run");
  HVU_CHECK(col_errors > 0, "no error on a co-located read");
  for (int c = 0; c < 5; c++) HVU_CHECK(motion.pair_cases[c] > 0, "co-located pair case %d never checked", c);
  HVU_CHECK(motion.mixed_pairs > 0, "no bottom co-located field under an upper entry of the other structure");
  HVU_CHECK(motion.same_parity > 0 && motion.other_parity > 0,
            "no field pair of a frame under a field picture with D_COLOC of its own parity or of the other");
  HVU_CHECK(motion.stale_pairs > 0, "no field picture's entry beside a stale entry of the current parity");
  std::printf("hv_nbr AXI_DW=%d seed=%llu: %llu cycles, %llu/%llu/%llu/%llu bundles, %llu stores, %llu co-located, "
              "%llu co-located errors, %llu early starts, %llu AR, %llu AW, pairs %llu/%llu/%llu/%llu/%llu, %llu mixed, "
              "field pairs of a frame %llu of the current and %llu of the other D_COLOC parity, %llu stale\n",
              bus_bytes * 8, (unsigned long long)seed, (unsigned long long)hvu::g_cycle,
              (unsigned long long)agents[0].bundles, (unsigned long long)agents[1].bundles,
              (unsigned long long)agents[2].bundles, (unsigned long long)agents[3].bundles,
              (unsigned long long)motion.stores, (unsigned long long)motion.cols, (unsigned long long)col_errors,
              (unsigned long long)early_starts, (unsigned long long)slave->rd_bursts,
              (unsigned long long)slave->wr_bursts, (unsigned long long)motion.pair_cases[0],
              (unsigned long long)motion.pair_cases[1], (unsigned long long)motion.pair_cases[2],
              (unsigned long long)motion.pair_cases[3], (unsigned long long)motion.pair_cases[4],
              (unsigned long long)motion.mixed_pairs, (unsigned long long)motion.same_parity,
              (unsigned long long)motion.other_parity, (unsigned long long)motion.stale_pairs);
  if (hvu::g_failed) {
    std::printf("FAIL\n");
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
