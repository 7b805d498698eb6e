#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vtb_hv_dbf.h"
#include "dbf_golden.h"
#include "hv_driver.h"
#include "hv_model.h"
#include "hv_mpeg2.h"
#include "hv_syntax.h"
#include "verilated.h"

int run_jpeg_cases(Vtb_hv_dbf* top, unsigned seed);
long run_jpeg_between(Vtb_hv_dbf* top);

namespace {

std::mt19937 rng(2024);
int rnd(int n) { return n <= 1 ? 0 : static_cast<int>(rng() % static_cast<unsigned>(n)); }
bool chance(int percent) { return rnd(100) < percent; }

long g_errors = 0;
#define CHECK(cond, ...)                 \
  do {                                   \
    if (!(cond)) {                       \
      if (g_errors < 40) {               \
        std::printf("ERROR: " __VA_ARGS__); \
        std::printf("\n");               \
      }                                  \
      g_errors++;                        \
    }                                    \
  } while (0)

// bit access into Verilator wide ports
template <typename W>
void put_bits(W& w, int lsb, int width, uint64_t v) {
  for (int i = 0; i < width; i++) {
    const int b = lsb + i;
    const uint32_t m = 1u << (b % 32);
    if ((v >> i) & 1) w[b / 32] |= m;
    else w[b / 32] &= ~m;
  }
}
template <typename W>
uint64_t get_bits(const W& w, int lsb, int width) {
  uint64_t v = 0;
  for (int i = 0; i < width; i++) {
    const int b = lsb + i;
    if ((w[b / 32] >> (b % 32)) & 1) v |= uint64_t(1) << i;
  }
  return v;
}

// ref_pic is the DPB index followed by the bottom bit
constexpr int kMotionBits = 6 + 14 + 14;

uint64_t pack_motion(const dbf::BlockMotion& m, int list) {
  const uint64_t ref = static_cast<uint64_t>(m.ref[list]) & 0x3f;
  const uint64_t mx = static_cast<uint64_t>(m.mv_x[list]) & 0x3fff;
  const uint64_t my = static_cast<uint64_t>(m.mv_y[list]) & 0x3fff;
  return (ref << 28) | (mx << 14) | my;
}

struct Config {
  std::string name;
  int w = 3, h = 3;
  bool mono = false;
  bool interlaced = false;
  int structure = 0;  // 0 frame, 1 top field, 2 bottom field; h is the frame's
  bool nv12 = false;
  bool reference = false;
  bool inter = false;
  bool smooth = true;
  int crop_x = 0, crop_y = 0, crop_w = -1, crop_h = -1;
  int pitch = 0;
  uint64_t target_luma = 0x10000, target_chroma = 0x30000;
  uint64_t out_luma = 0x50000, out_chroma = 0x70000;
  int stall = 30;         // percent of cycles a model holds back
  int max_latency = 40;   // write response latency
  int cb_off = 0, cr_off = 0;
  bool measure = false;
  int abort_at = -1;      // records taken before an engine clear ends the picture
  bool inter_cases = false;
  bool clip = false;      // a picture of a stream decoded by the reference model
  bool mpeg2 = false;     // not filtered, no filtered-row bundle or record
  int cycles_per_mb = 4000;  // before the picture counts as hung
};

constexpr size_t kMemBytes = 0x100000;
constexpr int kIntraDct = 9;
constexpr uint8_t kFill = 0xa5;

enum Region : uint8_t { R_NONE = 0, R_TILE = 1, R_NV12 = 2 };

struct Burst {
  uint64_t addr;
  int beats;
  int done = 0;
  uint64_t accepted_cycle;
};

struct Item {
  bool record;
  int blk;
  uint8_t pix[16];
  int mb;
};

class Bench {
 public:
  explicit Bench(Vtb_hv_dbf* top) : top_(top) {}

  void reset() {
    top_->rst_n = 0;
    top_->clk = 0;
    clear_inputs();
    for (int i = 0; i < 4; i++) tick_raw();
    top_->rst_n = 1;
    for (int i = 0; i < 2; i++) tick_raw();
  }

  void eng_clear() {
    top_->eng_clear = 1;
    tick_raw();
    top_->eng_clear = 0;
    tick_raw();
    CHECK(top_->idle, "unit not idle after the engine clear");
  }

  // Returns cycles from the start pulse to pic_done.
  long run(const Config& cfg, dbf::Picture& pic, dbf::Picture& golden, const dbf::Picture* model_out = nullptr);

 private:
  void clear_inputs() {
    top_->pic_start = 0;
    top_->eng_clear = 0;
    top_->pix_valid = 0;
    top_->mb_valid = 0;
    top_->flt_wr_ready = 0;
    top_->flt_up_valid = 0;
    top_->req_ready = 0;
    top_->data_ready = 0;
    top_->rsp_valid = 0;
    top_->rsp_error = 0;
  }
  void tick_raw() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    cycle_++;
  }

  Vtb_hv_dbf* top_;
  uint64_t cycle_ = 0;
};

void make_picture(const Config& cfg, dbf::Picture& pic) {
  pic.width_mbs = cfg.w;
  pic.height_mbs = cfg.h;
  pic.mono = cfg.mono;
  pic.cb_qp_offset = cfg.cb_off;
  pic.cr_qp_offset = cfg.cr_off;
  const int n = cfg.w * cfg.h;
  pic.mbs.assign(n, dbf::MbInfo());
  pic.luma.assign(n * 256, 0);
  pic.cb.assign(n * 64, 128);
  pic.cr.assign(n * 64, 128);

  // slices
  int slice = 0;
  int idc = rnd(3), aoff = rnd(13) - 6, boff = rnd(13) - 6;
  for (int m = 0; m < n; m++) {
    if (m > 0 && chance(100 * 3 / std::max(n, 4))) {
      slice++;
      idc = rnd(3);
      aoff = rnd(13) - 6;
      boff = rnd(13) - 6;
    }
    dbf::MbInfo& mb = pic.mbs[m];
    mb.slice_num = slice;
    mb.idc = idc;
    mb.alpha_offset_div2 = aoff;
    mb.beta_offset_div2 = boff;
    mb.qp = chance(15) ? rnd(52) : 20 + rnd(32);
    // MPEG-2 records carry quantiser_scale_code and no flags or motion for the filter
    if (cfg.mpeg2) {
      static const int mpeg2_kinds[] = {kIntraDct, dbf::P, dbf::B, dbf::P_SKIP, dbf::B_SKIP, dbf::CONCEAL};
      mb.kind = cfg.inter ? mpeg2_kinds[rnd(6)] : (chance(5) ? dbf::CONCEAL : kIntraDct);
      mb.qp = 1 + rnd(31);
      continue;
    }
    static const int intra_kinds[] = {dbf::I4X4, dbf::I8X8, dbf::I16X16, dbf::IPCM, dbf::CONCEAL};
    static const int inter_kinds[] = {dbf::P, dbf::B, dbf::P_SKIP, dbf::B_SKIP};
    if (cfg.inter && chance(80)) mb.kind = inter_kinds[rnd(4)];
    else mb.kind = chance(10) ? intra_kinds[3 + rnd(2)] : intra_kinds[rnd(3)];
    mb.transform_8x8 = mb.kind == dbf::I8X8 || ((mb.kind == dbf::P || mb.kind == dbf::B) && chance(40));
    const bool skip = mb.kind == dbf::P_SKIP || mb.kind == dbf::B_SKIP;
    for (int b8 = 0; b8 < 4; b8++) {
      bool any = false;
      for (int k = 0; k < 4; k++) {
        mb.nz[4 * b8 + k] = !skip && chance(dbf::is_intra(mb.kind) ? 35 : 12);
        any |= mb.nz[4 * b8 + k];
      }
      if (mb.transform_8x8)
        for (int k = 0; k < 4; k++) mb.nz[4 * b8 + k] = any;
    }
    if (!dbf::is_intra(mb.kind)) {
      // motion per 8x8 partition with occasional 4x4 differences
      for (int b8 = 0; b8 < 4; b8++) {
        dbf::BlockMotion base;
        const bool bi = mb.kind == dbf::B || mb.kind == dbf::B_SKIP;
        const int use = bi ? 1 + rnd(3) : 1;
        base.valid[0] = use & 1;
        base.valid[1] = (use >> 1) & 1;
        for (int l = 0; l < 2; l++) {
          base.ref[l] = base.valid[l] ? rnd(3) : 0;
          base.mv_x[l] = base.valid[l] ? rnd(13) - 6 : 0;
          base.mv_y[l] = base.valid[l] ? rnd(13) - 6 : 0;
        }
        // both lists on one picture with nearby vectors reach the crossed comparison
        if (base.valid[0] && base.valid[1] && chance(50)) {
          base.ref[1] = base.ref[0];
          base.mv_x[1] = base.mv_x[0] + rnd(9) - 4;
          base.mv_y[1] = base.mv_y[0] + rnd(9) - 4;
        }
        for (int k = 0; k < 4; k++) {
          dbf::BlockMotion bm = base;
          if (chance(30))
            for (int l = 0; l < 2; l++)
              if (bm.valid[l]) {
                bm.mv_x[l] += rnd(9) - 4;
                bm.mv_y[l] += rnd(9) - 4;
              }
          if (chance(10) && bm.valid[0]) bm.mv_x[0] = rnd(2000) - 1000;
          mb.motion[4 * b8 + k] = bm;
        }
      }
    }
  }

  // samples: flat 4x4 blocks with small noise give edges the filter acts on
  const int ls = pic.luma_stride(), cs = pic.chroma_stride();
  for (int by = 0; by < cfg.h * 4; by++)
    for (int bx = 0; bx < cfg.w * 4; bx++) {
      const int base = 30 + rnd(196);
      for (int y = 0; y < 4; y++)
        for (int x = 0; x < 4; x++) {
          const int v = cfg.smooth ? std::clamp(base + rnd(7) - 3, 0, 255) : rnd(256);
          pic.luma[(4 * by + y) * ls + 4 * bx + x] = static_cast<uint8_t>(v);
        }
    }
  if (!cfg.mono) {
    for (int by = 0; by < cfg.h * 2; by++)
      for (int bx = 0; bx < cfg.w * 2; bx++) {
        const int base_cb = 60 + rnd(136), base_cr = 60 + rnd(136);
        for (int y = 0; y < 4; y++)
          for (int x = 0; x < 4; x++) {
            const int i = (4 * by + y) * cs + 4 * bx + x;
            pic.cb[i] = static_cast<uint8_t>(cfg.smooth ? std::clamp(base_cb + rnd(5) - 2, 0, 255) : rnd(256));
            pic.cr[i] = static_cast<uint8_t>(cfg.smooth ? std::clamp(base_cr + rnd(5) - 2, 0, 255) : rnd(256));
          }
      }
  }
}

// inter edges of clause 8.7.2.1, each placed on the internal edges of two
// macroblocks, once between block columns and once between block rows
struct InterCase {
  const char* name;
  dbf::BlockMotion p, q;
  int bs;
};

dbf::BlockMotion one(int list, int ref, int x, int y) {
  dbf::BlockMotion m;
  m.valid[list] = true;
  m.ref[list] = ref;
  m.mv_x[list] = x;
  m.mv_y[list] = y;
  return m;
}

dbf::BlockMotion two(int ref0, int x0, int y0, int ref1, int x1, int y1) {
  dbf::BlockMotion m = one(0, ref0, x0, y0);
  m.valid[1] = true;
  m.ref[1] = ref1;
  m.mv_x[1] = x1;
  m.mv_y[1] = y1;
  return m;
}

const std::vector<InterCase>& inter_cases() {
  constexpr int A = 3, B = 7, C = 12;
  static const std::vector<InterCase> cases = {
      {"l0 same picture near", one(0, A, 0, 0), one(0, A, 3, -3), 0},
      {"l0 same picture x apart", one(0, A, 0, 0), one(0, A, 4, 0), 1},
      {"l0 same picture y apart", one(0, A, 1, 2), one(0, A, 1, -2), 1},
      {"l0 other picture", one(0, A, 0, 0), one(0, B, 0, 0), 1},
      {"l0 and l1 same picture", one(0, A, 2, 2), one(1, A, 0, 0), 0},
      {"l1 and l0 other picture", one(1, A, 0, 0), one(0, B, 1, 1), 1},
      {"l1 same picture apart", one(1, B, -5, 0), one(1, B, -1, 0), 1},
      {"l1 same picture near", one(1, B, -5, 0), one(1, B, -2, 3), 0},
      {"one vector and two", one(0, A, 0, 0), two(A, 0, 0, A, 0, 0), 1},
      {"same pairs near", two(A, 0, 0, B, 8, 8), two(A, 1, 1, B, 7, 9), 0},
      {"same pairs l0 apart", two(A, 0, 0, B, 8, 8), two(A, 4, 0, B, 8, 8), 1},
      {"same pairs l1 apart", two(A, 0, 0, B, 8, 8), two(A, 0, 0, B, 8, 12), 1},
      {"crossed pairs near", two(A, 0, 0, B, 8, 8), two(B, 7, 9, A, 1, -1), 0},
      {"crossed pairs p0 apart", two(A, 0, 0, B, 8, 8), two(B, 8, 8, A, 4, 0), 1},
      {"crossed pairs p1 apart", two(A, 0, 0, B, 8, 8), two(B, 12, 8, A, 0, 0), 1},
      {"q l1 other picture", two(A, 0, 0, B, 8, 8), two(A, 0, 0, C, 8, 8), 1},
      {"q l0 other picture", two(A, 0, 0, B, 8, 8), two(C, 0, 0, B, 8, 8), 1},
      {"p l1 on q l0 only", two(A, 0, 0, B, 8, 8), two(B, 8, 8, C, 0, 0), 1},
      {"p l0 on q l1 only", two(A, 0, 0, B, 8, 8), two(C, 8, 8, A, 0, 0), 1},
      {"one picture straight near", two(A, 0, 0, A, 8, 8), two(A, 1, 1, A, 7, 7), 0},
      {"one picture crossed near", two(A, 0, 0, A, 8, 8), two(A, 8, 8, A, 0, 0), 0},
      {"one picture both apart", two(A, 0, 0, A, 8, 8), two(A, 4, 4, A, 4, 4), 1},
      {"one picture and two", two(A, 0, 0, A, 8, 8), two(A, 0, 0, B, 8, 8), 1},
      {"two pictures and one", two(A, 0, 0, B, 8, 8), two(A, 0, 0, A, 8, 8), 1},
      {"other single picture", two(B, 0, 0, B, 0, 0), two(A, 0, 0, A, 0, 0), 1},
  };
  return cases;
}

// references of a field picture, DPB index and bottom bit as in the record
constexpr int field_ref(int dpb, int bottom) { return (dpb << 1) | bottom; }

// fields of buffers that differ only in DPB index bit 4 are different pictures
const std::vector<InterCase>& field_ref_cases() {
  constexpr int T0 = field_ref(0, 0), T16 = field_ref(16, 0), B1 = field_ref(1, 1), B17 = field_ref(17, 1);
  constexpr int B16 = field_ref(16, 1);
  static const std::vector<InterCase> cases = {
      {"top fields of buffers 0 and 16", one(0, T0, 0, 0), one(0, T16, 0, 0), 1},
      {"bottom fields of buffers 1 and 17", one(1, B1, 2, 0), one(1, B17, 2, 0), 1},
      {"buffer 0 twice and buffers 0 and 16", two(T0, 0, 0, T0, 0, 0), two(T0, 0, 0, T16, 0, 0), 1},
      {"two fields of buffer 16", one(0, T16, 0, 0), one(0, B16, 0, 0), 1},
      {"buffers 0 and 16 crossed near", two(T0, 0, 0, T16, 8, 8), two(T16, 8, 8, T0, 1, -1), 0},
      {"top field of buffer 16 near", one(0, T16, 0, 0), one(1, T16, 3, 1), 0},
  };
  return cases;
}

// macroblock 2i holds case i across block columns and 2i+1 across block rows.
// Flat blocks with a step of 12 at QP 38 keep every edge inside alpha and beta.
void make_inter_cases(const Config& cfg, const std::vector<InterCase>& cases, dbf::Picture& pic) {
  pic.width_mbs = cfg.w;
  pic.height_mbs = cfg.h;
  pic.mono = cfg.mono;
  pic.cb_qp_offset = cfg.cb_off;
  pic.cr_qp_offset = cfg.cr_off;
  const int n = cfg.w * cfg.h;
  CHECK(static_cast<size_t>(n) == 2 * cases.size(), "%s: %d macroblocks for %zu inter cases", cfg.name.c_str(), n,
        cases.size());
  pic.mbs.assign(n, dbf::MbInfo());
  for (int m = 0; m < n; m++) {
    const InterCase& c = cases[static_cast<size_t>(m / 2) % cases.size()];
    dbf::MbInfo& mb = pic.mbs[m];
    mb.qp = 38;
    bool l1 = false;
    for (int b = 0; b < 16; b++) {
      const int bx = ((b >> 2) & 1) * 2 + (b & 1), by = (b >> 3) * 2 + ((b >> 1) & 1);
      const int pos = (m & 1) ? by : bx;
      mb.motion[b] = (pos & 1) ? c.q : c.p;
      l1 |= mb.motion[b].valid[1];
    }
    mb.kind = l1 ? dbf::B : dbf::P;
  }

  const int ls = pic.luma_stride(), cs = pic.chroma_stride();
  pic.luma.assign(n * 256, 0);
  pic.cb.assign(n * 64, 0);
  pic.cr.assign(n * 64, 0);
  for (size_t i = 0; i < pic.luma.size(); i++) {
    const int x = static_cast<int>(i) % ls, y = static_cast<int>(i) / ls;
    pic.luma[i] = static_cast<uint8_t>(100 + 12 * ((x / 4 + y / 4) & 1) + rnd(3) - 1);
  }
  for (size_t i = 0; i < pic.cb.size(); i++) {
    const int x = static_cast<int>(i) % cs, y = static_cast<int>(i) / cs;
    pic.cb[i] = static_cast<uint8_t>(90 + 12 * ((x / 4 + y / 4) & 1) + rnd(3) - 1);
    pic.cr[i] = static_cast<uint8_t>(150 - 12 * ((x / 4 + y / 4) & 1) + rnd(3) - 1);
  }
}

// every case reaches the filter as intended, and on lines where bS 0 and 1 differ
void check_inter_cases(const std::vector<InterCase>& cases, const std::vector<dbf::LineTrace>& trace) {
  std::vector<int> lines(2 * cases.size(), 0);
  for (const dbf::LineTrace& t : trace) {
    const size_t i = static_cast<size_t>(t.mb / 2);
    const bool across = (t.mb & 1) ? !t.vertical : t.vertical;
    if (i >= cases.size() || t.comp != 0 || t.edge == 0 || !across) continue;
    CHECK(t.bs == cases[i].bs, "inter case %s: reference bS %d on edge %d line %d, rule gives %d", cases[i].name,
          t.bs, t.edge, t.line, cases[i].bs);
    CHECK(t.sensitive, "inter case %s: edge %d line %d would not show bS", cases[i].name, t.edge, t.line);
    lines[t.mb]++;
  }
  for (size_t m = 0; m < lines.size(); m++)
    CHECK(lines[m] == 48, "inter case %s: %d luma lines checked in macroblock %zu", cases[m / 2].name, lines[m], m);
}

// position of macroblock m in the record (pair row doubled plus the bottom flag in MBAFF frames)
// and the picture row of its row y, which interleaves for a field macroblock of an MBAFF frame
int record_y(const dbf::Picture& pic, int m) {
  return pic.mbaff ? 2 * ((m / 2) / pic.width_mbs) + (m & 1) : m / pic.width_mbs;
}
int record_x(const dbf::Picture& pic, int m) { return pic.mbaff ? (m / 2) % pic.width_mbs : m % pic.width_mbs; }
int picture_row(const dbf::Picture& pic, int m, int y, int rows) {
  if (!pic.mbaff) return rows * (m / pic.width_mbs) + y;
  const int pair_row = (m / 2) / pic.width_mbs;
  return pic.mbs[m].field ? 2 * rows * pair_row + (m & 1) + 2 * y : 2 * rows * pair_row + rows * (m & 1) + y;
}
// record whose bundle serves macroblock m, -1 in the first row: the bottom macroblock of the pair above in MBAFF
int above_record(const dbf::Picture& pic, int m) {
  if (!pic.mbaff) return m - pic.width_mbs;
  const int pair = m / 2 - pic.width_mbs;
  return pair < 0 ? -1 : 2 * pair + 1;
}

long Bench::run(const Config& cfg, dbf::Picture& pic, dbf::Picture& golden, const dbf::Picture* model_out) {
  const int w = cfg.w, h = pic.height_mbs, n = w * h;
  const int frame_h = cfg.h, frame_n = w * frame_h;
  const int crop_w = cfg.crop_w < 0 ? 16 * w - cfg.crop_x : cfg.crop_w;
  const int crop_h = cfg.crop_h < 0 ? 16 * frame_h - cfg.crop_y : cfg.crop_h;
  const int pitch = cfg.pitch ? cfg.pitch : ((crop_w + 15) / 16) * 16;
  const bool tiled = !cfg.nv12 || cfg.reference;
  const int chroma_rows = (crop_h + 1) / 2;
  const int chroma_bytes = 2 * ((crop_w + 1) / 2);

  // memory with the regions a write may touch
  std::vector<uint8_t> mem(kMemBytes, kFill), region(kMemBytes, R_NONE), writes(kMemBytes, 0);
  if (tiled) {
    for (int i = 0; i < frame_n * 256; i++) region[cfg.target_luma + i] = R_TILE;
    for (int i = 0; i < frame_n * 128; i++) region[cfg.target_chroma + i] = R_TILE;
  }
  if (cfg.nv12) {
    for (int y = 0; y < crop_h; y++)
      for (int x = 0; x < crop_w; x++) region[cfg.out_luma + uint64_t(y) * pitch + x] = R_NV12;
    for (int y = 0; y < chroma_rows; y++)
      for (int x = 0; x < chroma_bytes; x++) region[cfg.out_chroma + uint64_t(y) * pitch + x] = R_NV12;
  }

  // configuration
  top_->cfg_jpeg = 0;
  top_->cfg_mpeg2 = cfg.mpeg2;
  top_->cfg_structure = cfg.structure;
  top_->cfg_chroma = cfg.mono ? 0 : 1;
  top_->cfg_interlaced = cfg.interlaced;
  top_->cfg_is_reference = cfg.reference;
  top_->cfg_cb_qp_offset = cfg.cb_off & 0x1f;
  top_->cfg_cr_qp_offset = cfg.cr_off & 0x1f;
  top_->cfg_width_mbs = w;
  top_->cfg_height_mbs = frame_h;
  top_->cfg_pic_mbs = n;
  top_->cfg_target_luma = cfg.target_luma;
  top_->cfg_target_chroma = cfg.target_chroma;
  top_->cfg_out_nv12 = cfg.nv12;
  top_->cfg_out_luma = cfg.out_luma;
  top_->cfg_out_chroma = cfg.out_chroma;
  top_->cfg_out_pitch = pitch;
  top_->cfg_crop_x = cfg.crop_x;
  top_->cfg_crop_y = cfg.crop_y;
  top_->cfg_crop_width = crop_w;
  top_->cfg_crop_height = crop_h;

  // hv_ipred stream: 24 blocks in a shuffled order, then the record
  std::deque<Item> items;
  std::vector<int> expected_slots;
  for (int m = 0; m < n; m++) {
    const int mx = record_x(pic, m);
    std::vector<int> order(24);
    for (int i = 0; i < 24; i++) order[i] = i;
    std::shuffle(order.begin(), order.end(), rng);
    for (int b : order) {
      Item it{};
      it.record = false;
      it.blk = b;
      it.mb = m;
      for (int k = 0; k < 16; k++) {
        const int r = k / 4, c = k % 4;
        if (b < 16) {
          const int bx = ((b >> 2) & 1) * 2 + (b & 1), by = (b >> 3) * 2 + ((b >> 1) & 1);
          it.pix[k] = pic.luma[picture_row(pic, m, 4 * by + r, 16) * pic.luma_stride() + 16 * mx + 4 * bx + c];
        } else {
          const int j = (b - 16) & 3;
          const std::vector<uint8_t>& plane = b < 20 ? pic.cb : pic.cr;
          it.pix[k] = plane[picture_row(pic, m, 4 * (j >> 1) + r, 8) * pic.chroma_stride() + 8 * mx + 4 * (j & 1) + c];
        }
      }
      items.push_back(it);
    }
    Item rec{};
    rec.record = true;
    rec.mb = m;
    items.push_back(rec);
    const bool last_in_slice = m == n - 1 || pic.mbs[m + 1].slice_num != pic.mbs[m].slice_num;
    if (last_in_slice) expected_slots.push_back(pic.mbs[m].slice_num & 3);
  }

  // golden, the input itself for MPEG-2
  golden = pic;
  if (!cfg.mpeg2) dbf::filter_picture(golden);

  // a decoded picture is checked against the model's own filter, which must agree with the reference above
  if (model_out) {
    long differ = 0;
    for (size_t i = 0; i < golden.luma.size(); i++) differ += golden.luma[i] != model_out->luma[i];
    for (size_t i = 0; i < golden.cb.size(); i++)
      differ += (golden.cb[i] != model_out->cb[i]) + (golden.cr[i] != model_out->cr[i]);
    CHECK(differ == 0, "%s: %ld samples of the %s differ from the model", cfg.name.c_str(), differ,
          cfg.mpeg2 ? "records" : "reference filter");
    golden = *model_out;
  }

  // start
  top_->pic_start = 1;
  tick_raw();
  top_->pic_start = 0;
  const uint64_t start_cycle = cycle_;

  bool item_offered = false;
  std::vector<std::vector<uint32_t>> records(n);
  std::vector<uint64_t> record_cycle(n, 0);
  int records_written = 0;
  int bundle_next = 0;
  bool bundle_offered = false;
  std::vector<uint32_t> garbage(64);
  std::deque<Burst> bursts;       // accepted, data not complete
  std::deque<uint64_t> responses; // due cycles
  uint64_t last_response_due = 0;
  long requests = 0, responses_sent = 0;
  size_t slot_index = 0;
  int pic_done_count = 0;
  uint64_t done_cycle = 0;
  std::vector<uint64_t> record_accept_cycles;
  const uint64_t limit = start_cycle + uint64_t(cfg.cycles_per_mb) * n + 20000;
  const int stall = cfg.stall;
  bool aborting = false;
  uint64_t abort_cycle = 0;
  bool cleared = false;

  while (cycle_ < limit) {
    // an engine clear follows once the memory port has drained, as after hv_mif's drain
    if (!aborting && cfg.abort_at >= 0 && static_cast<int>(record_accept_cycles.size()) >= cfg.abort_at) {
      aborting = true;
      abort_cycle = cycle_;
    }
    top_->eng_clear = aborting && bursts.empty() && responses.empty() && cycle_ > abort_cycle + 30;
    if (aborting) {
      item_offered = false;
      bundle_offered = false;
    }
    // drive inputs for this cycle
    if (!aborting && !item_offered && !items.empty() && !chance(stall)) item_offered = true;
    top_->pix_valid = 0;
    top_->mb_valid = 0;
    if (item_offered) {
      const Item& it = items.front();
      const dbf::MbInfo& mb = pic.mbs[it.mb];
      if (!it.record) {
        top_->pix_valid = 1;
        top_->pix_blk = it.blk;
        for (int k = 0; k < 16; k++) put_bits(top_->pix_data, 8 * k, 8, it.pix[k]);
      } else {
        const int m = it.mb;
        top_->mb_valid = 1;
        top_->mb_x = record_x(pic, m);
        top_->mb_y = record_y(pic, m);
        top_->mb_slot = mb.slice_num & 3;
        top_->mb_slice_num = mb.slice_num;
        top_->mb_last_in_slice = m == n - 1 || pic.mbs[m + 1].slice_num != mb.slice_num;
        top_->mb_last_in_pic = m == n - 1;
        top_->mb_kind = mb.kind;
        top_->mb_field = !cfg.mpeg2 && (pic.field || mb.field);
        top_->mb_bottom = pic.mbaff && (m & 1);
        top_->mb_transform_8x8 = mb.transform_8x8;
        top_->mb_qp_y = mb.qp;
        uint32_t nz = 0, v0 = 0, v1 = 0;
        for (int b = 0; b < 16; b++) {
          nz |= uint32_t(mb.nz[b]) << b;
          v0 |= uint32_t(mb.motion[b].valid[0]) << b;
          v1 |= uint32_t(mb.motion[b].valid[1]) << b;
          for (int l = 0; l < 2; l++) put_bits(top_->mb_motion, (2 * b + l) * kMotionBits, kMotionBits, pack_motion(mb.motion[b], l));
        }
        top_->mb_luma_nz = nz;
        top_->mb_valid_l0 = v0;
        top_->mb_valid_l1 = v1;
        top_->mb_deblock_idc = mb.idc;
        top_->mb_alpha_offset_div2 = mb.alpha_offset_div2 & 0xf;
        top_->mb_beta_offset_div2 = mb.beta_offset_div2 & 0xf;
      }
    }

    // hv_nbr: a bundle is served once its record has been written, after a delay. In MPEG-2
    // pictures every bundle is offered at once, empty, as hv_nbr does, and none may be taken.
    if (cfg.mpeg2) {
      bundle_offered = !aborting && bundle_next < n;
      top_->flt_up_valid = bundle_offered;
      top_->flt_up_avail = 0;
      for (int i = 0; i < 64; i++) {
        top_->flt_up_raw[i] = 0;
        top_->flt_up_top_raw[i] = 0;
      }
    } else if (!aborting && !bundle_offered && bundle_next < n) {
      const int above = above_record(pic, bundle_next);
      if (above < 0) {
        bundle_offered = !chance(stall);
      } else if (above < records_written && cycle_ >= record_cycle[above] + 3 + (stall ? rnd(20) : 0)) {
        bundle_offered = true;
      }
    }
    if (!cfg.mpeg2) top_->flt_up_valid = bundle_offered;
    if (bundle_offered && !cfg.mpeg2) {
      const int above = above_record(pic, bundle_next);
      top_->flt_up_avail = above >= 0;
      if (above >= 0) {
        for (int i = 0; i < 64; i++) top_->flt_up_raw[i] = records[above][i];
      } else {
        for (int i = 0; i < 64; i++) top_->flt_up_raw[i] = garbage[i] = static_cast<uint32_t>(rng());
      }
      // the top macroblock of the pair above in MBAFF frames, otherwise unused
      for (int i = 0; i < 64; i++)
        top_->flt_up_top_raw[i] = (pic.mbaff && above > 0) ? records[above - 1][i] : 0;
    }
    top_->flt_wr_ready = !chance(stall);

    // memory port
    top_->req_ready = !aborting && !chance(stall);
    top_->data_ready = !chance(stall);
    top_->rsp_valid = !responses.empty() && responses.front() <= cycle_;
    top_->rsp_error = 0;

    top_->clk = 0;
    top_->eval();

    // handshakes at this edge
    const bool pix_fire = top_->pix_valid && top_->pix_ready;
    const bool mb_fire = top_->mb_valid && top_->mb_ready;
    const bool up_fire = top_->flt_up_valid && top_->flt_up_ready;
    const bool wr_fire = top_->flt_wr_valid && top_->flt_wr_ready;
    const bool req_fire = top_->req_valid && top_->req_ready;
    const bool data_fire = top_->data_valid && top_->data_ready;
    const bool rsp_fire = top_->rsp_valid;

    if (pix_fire || mb_fire) {
      items.pop_front();
      item_offered = false;
      if (mb_fire) record_accept_cycles.push_back(cycle_);
    }
    if (up_fire) {
      CHECK(!cfg.mpeg2, "%s: filtered-row bundle taken in an MPEG-2 picture", cfg.name.c_str());
      bundle_offered = false;
      bundle_next++;
    }
    if (wr_fire && cfg.mpeg2) {
      CHECK(false, "%s: filtered-row record written in an MPEG-2 picture", cfg.name.c_str());
    } else if (wr_fire) {
      CHECK(records_written < n, "%s: more filtered-row records than macroblocks", cfg.name.c_str());
      if (records_written < n) {
        const int m = records_written;
        const dbf::MbInfo& mb = pic.mbs[m];
        records[m].assign(64, 0);
        for (int i = 0; i < 64; i++) records[m][i] = top_->flt_wr_raw[i];
        record_cycle[m] = cycle_;
        CHECK(top_->flt_wr_kind == mb.kind, "%s: record %d kind %d", cfg.name.c_str(), m, top_->flt_wr_kind);
        CHECK(top_->flt_wr_qp_y == mb.qp, "%s: record %d qp %d", cfg.name.c_str(), m, top_->flt_wr_qp_y);
        CHECK(top_->flt_wr_slice_num == static_cast<uint32_t>(mb.slice_num), "%s: record %d slice", cfg.name.c_str(),
              m);
        CHECK(top_->flt_wr_transform_8x8 == mb.transform_8x8, "%s: record %d transform flag", cfg.name.c_str(), m);
        CHECK(!top_->flt_wr_spare_nonzero, "%s: record %d spare bits set", cfg.name.c_str(), m);
        for (int c = 0; c < 4; c++) {
          const int b = dbf::blk_index(c, 3);
          CHECK(((top_->flt_wr_luma_nz >> c) & 1) == mb.nz[b], "%s: record %d nz %d", cfg.name.c_str(), m, c);
          CHECK(((top_->flt_wr_valid_l0 >> c) & 1) == mb.motion[b].valid[0], "%s: record %d valid_l0", cfg.name.c_str(),
                m);
          CHECK(((top_->flt_wr_valid_l1 >> c) & 1) == mb.motion[b].valid[1], "%s: record %d valid_l1", cfg.name.c_str(),
                m);
          for (int l = 0; l < 2; l++)
            CHECK(get_bits(top_->flt_wr_motion, (2 * c + l) * kMotionBits, kMotionBits) == pack_motion(mb.motion[b], l),
                  "%s: record %d motion %d", cfg.name.c_str(), m, c);
        }
        // the last macroblock row is final in the record
        if (!pic.mbaff && m / w == h - 1) {
          for (int r = 0; r < 4; r++)
            for (int c = 0; c < 16; c++) {
              const int got = static_cast<int>(get_bits(top_->flt_wr_luma, ((4 + r) * 16 + c) * 8, 8));
              const int exp = golden.luma[(16 * (m / w) + 12 + r) * golden.luma_stride() + 16 * (m % w) + c];
              CHECK(got == exp, "%s: record %d luma row %d col %d got %d expected %d", cfg.name.c_str(), m, 12 + r, c,
                    got, exp);
            }
        }
        records_written++;
      }
    }
    if (req_fire) {
      const uint64_t a = top_->req_addr;
      const int beats = top_->req_len + 1;
      requests++;
      CHECK((a & 15) == 0, "%s: request address %llx not aligned", cfg.name.c_str(), (unsigned long long)a);
      CHECK(beats <= 16, "%s: request of %d beats", cfg.name.c_str(), beats);
      CHECK((a >> 12) == ((a + 16 * beats - 1) >> 12), "%s: request %llx+%d crosses 4 KB", cfg.name.c_str(),
            (unsigned long long)a, beats);
      bursts.push_back(Burst{a, beats, 0, cycle_});
    }
    // write data stays valid from the cycle after the request is taken to its last beat
    if (!bursts.empty() && bursts.front().accepted_cycle < cycle_)
      CHECK(top_->data_valid, "%s: write data not valid inside a burst at cycle %llu", cfg.name.c_str(),
            (unsigned long long)cycle_);
    if (data_fire) {
      CHECK(!bursts.empty(), "%s: write data with no request", cfg.name.c_str());
      if (!bursts.empty()) {
        Burst& b = bursts.front();
        const uint64_t a = b.addr + 16 * b.done;
        const uint32_t strb = top_->data_strb;
        for (int k = 0; k < 16; k++) {
          if (!((strb >> k) & 1)) continue;
          const uint64_t addr = a + k;
          CHECK(addr < kMemBytes && region[addr] != R_NONE, "%s: write outside the buffers at %llx",
                cfg.name.c_str(), (unsigned long long)addr);
          if (addr < kMemBytes) {
            mem[addr] = static_cast<uint8_t>(get_bits(top_->data, 8 * k, 8));
            writes[addr]++;
          }
        }
        b.done++;
        CHECK(top_->data_last == (b.done == b.beats), "%s: last flag wrong on beat %d of %d", cfg.name.c_str(), b.done,
              b.beats);
        if (b.done == b.beats) {
          const uint64_t due = std::max(last_response_due + 1, cycle_ + 1 + rnd(cfg.max_latency + 1));
          last_response_due = due;
          responses.push_back(due);
          bursts.pop_front();
        }
      }
    }
    if (rsp_fire) {
      responses.pop_front();
      responses_sent++;
    }
    if (top_->slot_free_valid) {
      CHECK(slot_index < expected_slots.size(), "%s: extra slot release", cfg.name.c_str());
      if (slot_index < expected_slots.size())
        CHECK(top_->slot_free == static_cast<uint32_t>(expected_slots[slot_index]), "%s: slot %d released, expected %d",
              cfg.name.c_str(), top_->slot_free, expected_slots[slot_index]);
      slot_index++;
    }
    if (top_->pic_done) {
      pic_done_count++;
      done_cycle = cycle_;
      CHECK(bursts.empty() && responses.empty() && requests == responses_sent,
            "%s: picture done with writes outstanding", cfg.name.c_str());
    }

    const bool clear_now = top_->eng_clear;
    top_->clk = 1;
    top_->eval();
    cycle_++;
    if (clear_now) {
      cleared = true;
      break;
    }
    if (pic_done_count && cycle_ > done_cycle + 50) break;
  }

  if (cfg.abort_at >= 0) {
    // after the clear the unit is idle and stays quiet
    top_->eng_clear = 0;
    CHECK(cleared, "%s: the port never drained for the engine clear", cfg.name.c_str());
    CHECK(pic_done_count == 0, "%s: picture completed before the clear", cfg.name.c_str());
    for (int i = 0; i < 100; i++) {
      top_->clk = 0;
      top_->eval();
      CHECK(top_->idle && !top_->req_valid && !top_->data_valid && !top_->flt_wr_valid && !top_->pic_done &&
                !top_->slot_free_valid,
            "%s: activity after the engine clear", cfg.name.c_str());
      top_->clk = 1;
      top_->eval();
      cycle_++;
    }
    std::printf("%-22s %2dx%-2d MBs: cleared after %d records\n", cfg.name.c_str(), w, h, cfg.abort_at);
    return 0;
  }

  CHECK(pic_done_count == 1, "%s: pic_done pulsed %d times", cfg.name.c_str(), pic_done_count);
  // a picture that never completes leaves the unit busy, so the run stops here
  if (pic_done_count == 0) {
    std::printf("unit_dbf: FAIL (%s hung)\n", cfg.name.c_str());
    std::exit(1);
  }
  CHECK(items.empty(), "%s: %zu input items never taken", cfg.name.c_str(), items.size());
  CHECK(records_written == (cfg.mpeg2 ? 0 : n), "%s: %d records written for %d macroblocks", cfg.name.c_str(),
        records_written, n);
  CHECK(bundle_next == (cfg.mpeg2 ? 0 : n), "%s: %d bundles taken", cfg.name.c_str(), bundle_next);
  CHECK(slot_index == expected_slots.size(), "%s: %zu slot releases, expected %zu", cfg.name.c_str(), slot_index,
        expected_slots.size());
  CHECK(top_->idle, "%s: unit not idle at the end", cfg.name.c_str());
  CHECK(requests == responses_sent, "%s: responses missing", cfg.name.c_str());

  // every byte written once
  long multi = 0;
  for (size_t i = 0; i < kMemBytes; i++) multi += writes[i] > 1;
  CHECK(multi == 0, "%s: %ld bytes written more than once", cfg.name.c_str(), multi);

  // the frame as the picture leaves it, -1 where a field picture must not write: field row r
  // is frame row 2r for a top field and 2r + 1 for a bottom field, in luma and in chroma
  const int parity = cfg.structure == 2 ? 1 : 0;
  const int row_scale = (cfg.structure == 1 || cfg.structure == 2) ? 2 : 1;
  const int fls = 16 * w, fcs = 8 * w;
  std::vector<int> frame_y(fls * 16 * frame_h, -1), frame_cb(fcs * 8 * frame_h, -1), frame_cr(fcs * 8 * frame_h, -1);
  for (int r = 0; r < 16 * h; r++)
    for (int x = 0; x < fls; x++) frame_y[(row_scale * r + parity) * fls + x] = golden.luma[r * golden.luma_stride() + x];
  for (int r = 0; r < 8 * h; r++)
    for (int x = 0; x < fcs; x++) {
      frame_cb[(row_scale * r + parity) * fcs + x] = golden.cb[r * golden.chroma_stride() + x];
      frame_cr[(row_scale * r + parity) * fcs + x] = golden.cr[r * golden.chroma_stride() + x];
    }
  auto matches = [&](uint64_t a, int exp) {
    return exp < 0 ? (mem[a] == kFill && writes[a] == 0) : (mem[a] == exp && writes[a] == 1);
  };

  // tiled buffer
  long tile_bad = 0, nv_bad = 0;
  if (tiled) {
    for (int m = 0; m < frame_n; m++) {
      const int mx = m % w, my = m / w;
      for (int k = 0; k < 16; k++) {
        const int r = cfg.interlaced ? (k < 8 ? 2 * k : 2 * (k - 8) + 1) : k;
        for (int c = 0; c < 16; c++) {
          const uint64_t a = cfg.target_luma + 256ull * m + 16 * k + c;
          const int exp = frame_y[(16 * my + r) * fls + 16 * mx + c];
          if (!matches(a, exp)) {
            if (tile_bad < 10)
              std::printf("ERROR: %s: tile luma mb %d row %d col %d got %d expected %d (writes %d)\n", cfg.name.c_str(),
                          m, r, c, mem[a], exp, writes[a]);
            tile_bad++;
          }
        }
      }
      for (int k = 0; k < 8; k++) {
        const int r = cfg.interlaced ? (k < 4 ? 2 * k : 2 * (k - 4) + 1) : k;
        for (int c = 0; c < 16; c++) {
          const uint64_t a = cfg.target_chroma + 128ull * m + 16 * k + c;
          const std::vector<int>& plane = (c & 1) ? frame_cr : frame_cb;
          const int exp = plane[(8 * my + r) * fcs + 8 * mx + c / 2];
          if (!matches(a, exp)) {
            if (tile_bad < 10)
              std::printf("ERROR: %s: tile chroma mb %d row %d byte %d got %d expected %d (writes %d)\n",
                          cfg.name.c_str(), m, r, c, mem[a], exp, writes[a]);
            tile_bad++;
          }
        }
      }
    }
  }
  if (cfg.nv12) {
    for (int y = 0; y < crop_h; y++)
      for (int x = 0; x < crop_w; x++) {
        const uint64_t a = cfg.out_luma + uint64_t(y) * pitch + x;
        const int exp = frame_y[(cfg.crop_y + y) * fls + cfg.crop_x + x];
        if (!matches(a, exp)) {
          if (nv_bad < 10)
            std::printf("ERROR: %s: nv12 luma (%d,%d) got %d expected %d (writes %d)\n", cfg.name.c_str(), x, y,
                        mem[a], exp, writes[a]);
          nv_bad++;
        }
      }
    for (int y = 0; y < chroma_rows; y++)
      for (int x = 0; x < chroma_bytes; x++) {
        const uint64_t a = cfg.out_chroma + uint64_t(y) * pitch + x;
        const int cx = cfg.crop_x / 2 + x / 2, cy = cfg.crop_y / 2 + y;
        const std::vector<int>& plane = (x & 1) ? frame_cr : frame_cb;
        const int exp = plane[cy * fcs + cx];
        if (!matches(a, exp)) {
          if (nv_bad < 10)
            std::printf("ERROR: %s: nv12 chroma (%d,%d) got %d expected %d (writes %d)\n", cfg.name.c_str(), x, y,
                        mem[a], exp, writes[a]);
          nv_bad++;
        }
      }
  }
  g_errors += tile_bad + nv_bad;

  // the reference must differ from the input, or the comparison proves little. An MPEG-2
  // picture counts what the H.264 filter would have changed, with its quantiser_scale_code
  // raised by 20 so that the range of QP where the filter acts is reached.
  dbf::Picture filtered = golden;
  if (cfg.mpeg2) {
    for (dbf::MbInfo& mb : filtered.mbs) {
      if (mb.kind == kIntraDct) mb.kind = dbf::I16X16;
      mb.qp = std::min(mb.qp + 20, 51);
    }
    filtered.field = cfg.structure != 0;
    // the coverage counts of the H.264 pictures stay as they were
    const std::vector<int>* ref_frame = dbf::ref_frame;
    std::vector<dbf::LineTrace>* trace = dbf::line_trace;
    long saved_bs[5], saved_field[3];
    std::copy(dbf::bs_lines, dbf::bs_lines + 5, saved_bs);
    std::copy(dbf::field_rule_lines, dbf::field_rule_lines + 3, saved_field);
    dbf::ref_frame = nullptr;
    dbf::line_trace = nullptr;
    dbf::filter_picture(filtered);
    dbf::ref_frame = ref_frame;
    dbf::line_trace = trace;
    std::copy(saved_bs, saved_bs + 5, dbf::bs_lines);
    std::copy(saved_field, saved_field + 3, dbf::field_rule_lines);
  }
  long changed = 0;
  for (size_t i = 0; i < pic.luma.size(); i++) changed += pic.luma[i] != filtered.luma[i];
  long changed_c = 0;
  for (size_t i = 0; i < pic.cb.size(); i++)
    changed_c += (pic.cb[i] != filtered.cb[i]) + (pic.cr[i] != filtered.cr[i]);

  const long cycles = static_cast<long>(done_cycle - start_cycle);
  double interval = 0;
  if (record_accept_cycles.size() > 4) {
    const size_t a = record_accept_cycles.size() / 4, b = record_accept_cycles.size() - 1;
    interval = double(record_accept_cycles[b] - record_accept_cycles[a]) / double(b - a);
  }
  std::printf("%-22s %2dx%-2d MBs: %6ld cycles, %6.1f cycles/MB total, %6.1f cycles/MB steady, %ld luma %ld chroma "
              "samples %s, %ld bursts%s\n",
              cfg.name.c_str(), w, h, cycles, double(cycles) / n, interval, changed, changed_c,
              cfg.mpeg2 ? "that the filter would change at QP + 20" : "changed by the filter", requests,
              (tile_bad || nv_bad) ? " MISMATCH" : "");
  return cycles;
}

// pictures of a stream as the model decodes them: the records and samples that reach the loop
// filter, and the model's filtered picture
struct ClipPicture {
  Config cfg;
  dbf::Picture pic;
  dbf::Picture filtered;
  std::vector<int> frames;  // DPB index of each reference identity
};

bool read_stream(const char* path, std::vector<uint8_t>& out) {
  FILE* f = std::fopen(path, "rb");
  if (!f) return false;
  uint8_t buf[65536];
  size_t n;
  while ((n = std::fread(buf, 1, sizeof buf, f)) > 0) out.insert(out.end(), buf, buf + n);
  std::fclose(f);
  return true;
}

void copy_planes(const hv::Frame& frame, dbf::Picture& pic) {
  pic.luma = frame.y;
  pic.cb = frame.cb;
  pic.cr = frame.cr;
}

// ref_pic of the record is the value hv_mvp gives, the DPB index followed by the bottom bit of
// a field reference. The model names a field by the DPB index and a parity in bits 6:5.
void add_clip_picture(const std::string& name, const hv::PictureJob& job, const hv::H264Model& model,
                      std::vector<ClipPicture>& out) {
  ClipPicture cp;
  Config& c = cp.cfg;
  c.name = "clip_" + name + "_" + std::to_string(job.seq);
  c.clip = true;
  c.w = job.width_mbs;
  c.h = job.height_mbs;
  c.structure = job.structure;
  c.interlaced = job.interlaced;
  c.mono = job.chroma == 0;
  c.nv12 = true;
  c.reference = true;
  c.crop_x = job.crop_x;
  c.crop_y = job.crop_y;
  c.crop_w = job.crop_width;
  c.crop_h = job.crop_height;
  c.cb_off = job.cb_qp_offset;
  c.cr_off = job.cr_qp_offset;
  c.stall = 20;
  // planes placed one after the other, so large pictures fit the memory model
  const uint64_t luma_bytes = 256ull * job.width_mbs * job.height_mbs;
  const uint64_t raster_bytes = 256ull * job.width_mbs * job.height_mbs;
  c.target_luma = 0x10000;
  c.target_chroma = (c.target_luma + luma_bytes + 0xfff) & ~0xfffull;
  c.out_luma = (c.target_chroma + luma_bytes / 2 + 0xfff) & ~0xfffull;
  c.out_chroma = (c.out_luma + raster_bytes + 0xfff) & ~0xfffull;
  CHECK(c.out_chroma + raster_bytes / 2 <= kMemBytes, "%s: picture too large for the memory model", c.name.c_str());

  dbf::Picture& pic = cp.pic;
  pic.width_mbs = job.width_mbs;
  pic.height_mbs = job.field() ? job.height_mbs / 2 : job.height_mbs;
  pic.mbaff = job.mbaff();
  pic.mono = c.mono;
  pic.field = job.field();
  pic.cb_qp_offset = job.cb_qp_offset;
  pic.cr_qp_offset = job.cr_qp_offset;
  copy_planes(model.unfiltered(), pic);
  cp.filtered = pic;
  copy_planes(model.filtered(), cp.filtered);

  auto identity = [](int ref_pic) { return ((ref_pic & 31) << 1) | (((ref_pic >> 5) & 3) == 2 ? 1 : 0); };
  const std::vector<hv::MbRecord>& records = model.records();
  CHECK(records.size() == static_cast<size_t>(pic.width_mbs * pic.height_mbs), "%s: %zu records", c.name.c_str(),
        records.size());
  pic.mbs.assign(records.size(), dbf::MbInfo());
  for (size_t m = 0; m < records.size(); m++) {
    const hv::MbRecord& r = records[m];
    dbf::MbInfo& mb = pic.mbs[m];
    mb.kind = r.kind;
    mb.field = job.mbaff() && r.field;
    mb.qp = r.qp_y;
    mb.transform_8x8 = r.transform_8x8;
    mb.slice_num = r.slice_num;
    mb.idc = r.deblock_idc;
    mb.alpha_offset_div2 = r.alpha_offset_div2;
    mb.beta_offset_div2 = r.beta_offset_div2;
    for (int b = 0; b < 16; b++) {
      mb.nz[b] = (r.luma_nz >> b) & 1;
      for (int l = 0; l < 2; l++) {
        dbf::BlockMotion& bm = mb.motion[b];
        bm.valid[l] = r.ref_pic[l][b] >= 0;
        bm.ref[l] = bm.valid[l] ? identity(r.ref_pic[l][b]) : 0;
        bm.mv_x[l] = bm.valid[l] ? r.mv[l][b][0] : 0;
        bm.mv_y[l] = bm.valid[l] ? r.mv[l][b][1] : 0;
      }
    }
  }
  for (int ref_pic = 0; ref_pic < 64; ref_pic++) cp.frames.push_back(ref_pic >> 1);
  out.push_back(std::move(cp));
}

// decodes a stream with the model and keeps its frame and field pictures, MBAFF frames apart
bool load_clip(const char* path, std::vector<ClipPicture>& pictures, std::vector<ClipPicture>* mbaff) {
  std::vector<uint8_t> data;
  if (!read_stream(path, data)) return false;
  std::string name = path;
  name = name.substr(name.find_last_of('/') + 1);
  name = name.substr(0, name.find('.'));
  const uint64_t base = 0x10000;
  hv::SpanMem mem(data.data(), data.size(), base);
  std::vector<hv::NalUnit> nals = hv::split_annexb(data.data(), data.size(), base);
  hv::H264Driver driver;
  hv::H264Model model;
  model.options.inter_slices = true;
  model.options.hw_cabac = true;
  model.options.hw_interlaced = true;
  auto process = [&]() {
    while (!driver.events.empty()) {
      hv::DriverEvent ev = driver.events.front();
      driver.events.pop_front();
      if (ev.kind != hv::DriverEvent::DECODE) continue;
      const hv::PictureResult r = model.decode_picture(ev.job, mem);
      CHECK(!r.parse_error && r.concealed == 0, "%s: picture %u not decoded cleanly", name.c_str(), ev.job.seq);
      if (ev.job.mbaff()) {
        if (mbaff) add_clip_picture(name, ev.job, model, *mbaff);
      } else {
        add_clip_picture(name, ev.job, model, pictures);
      }
    }
  };
  for (const hv::NalUnit& n : nals) {
    driver.push_nal(mem, n);
    process();
  }
  driver.flush();
  process();
  return true;
}

// MPEG-2 pictures as the model reconstructs them from a +m2v=PATH:COUNT argument, each driven
// with its records and samples and checked against the model's picture. The output format
// changes from picture to picture.
bool load_m2_clip(const std::string& arg, std::vector<ClipPicture>& pictures) {
  const size_t colon = arg.find_last_of(':');
  if (colon == std::string::npos) return false;
  const std::string path = arg.substr(0, colon);
  const int count = std::atoi(arg.c_str() + colon + 1);
  std::vector<uint8_t> data;
  if (!read_stream(path.c_str(), data)) return false;
  std::string name = path.substr(path.find_last_of('/') + 1);
  name = name.substr(0, name.find('.'));
  const uint64_t base = 0x10000000;
  hv::SpanMem mem(data.data(), data.size(), base);
  hv::mpeg2::Driver driver;
  std::string error;
  if (!driver.parse(data.data(), data.size(), base, error)) {
    std::printf("ERROR: %s: %s\n", name.c_str(), error.c_str());
    return false;
  }
  auto model = std::make_unique<hv::mpeg2::Model>();
  for (size_t i = 0; i < driver.jobs.size() && static_cast<int>(i) < count; i++) {
    const hv::mpeg2::Job& job = driver.jobs[i];
    model->decode_picture(job, mem);
    ClipPicture cp;
    Config& c = cp.cfg;
    c.name = "m2_" + name + "_" + std::to_string(i);
    c.clip = true;
    c.mpeg2 = true;
    c.w = job.width_mbs;
    c.h = job.height_mbs;
    c.structure = job.structure;
    c.interlaced = job.interlaced;
    c.nv12 = i % 3 != 0;
    c.reference = i % 3 != 2;
    c.crop_x = job.crop_x;
    c.crop_y = job.crop_y;
    c.crop_w = job.crop_width;
    c.crop_h = job.crop_height;
    c.stall = 20;
    const uint64_t luma_bytes = 256ull * job.width_mbs * job.height_mbs;
    c.target_luma = 0x10000;
    c.target_chroma = (c.target_luma + luma_bytes + 0xfff) & ~0xfffull;
    c.out_luma = (c.target_chroma + luma_bytes / 2 + 0xfff) & ~0xfffull;
    c.out_chroma = (c.out_luma + luma_bytes + 0xfff) & ~0xfffull;
    CHECK(c.out_chroma + luma_bytes / 2 <= kMemBytes, "%s: picture too large for the memory model", c.name.c_str());

    dbf::Picture& pic = cp.pic;
    pic.width_mbs = job.width_mbs;
    pic.height_mbs = job.field() ? job.height_mbs / 2 : job.height_mbs;
    pic.field = job.field();
    pic.luma.assign(pic.width_mbs * pic.height_mbs * 256, 0);
    pic.cb.assign(pic.width_mbs * pic.height_mbs * 64, 0);
    pic.cr.assign(pic.width_mbs * pic.height_mbs * 64, 0);
    const std::vector<hv::MbRecord>& records = model->records();
    const std::vector<hv::mpeg2::MbInfo>& info = model->info();
    CHECK(records.size() == static_cast<size_t>(pic.width_mbs * pic.height_mbs) && info.size() == records.size(),
          "%s: %zu records", c.name.c_str(), records.size());
    if (records.size() != static_cast<size_t>(pic.width_mbs * pic.height_mbs) || info.size() != records.size()) {
      return false;
    }
    pic.mbs.assign(records.size(), dbf::MbInfo());
    const int ls = pic.luma_stride(), cs = pic.chroma_stride();
    for (size_t m = 0; m < records.size(); m++) {
      const hv::MbRecord& r = records[m];
      dbf::MbInfo& mb = pic.mbs[m];
      mb.kind = r.kind;
      mb.qp = info[m].quantiser_scale_code;
      mb.slice_num = r.slice_num < 0 ? 0 : r.slice_num;
      for (int b = 0; b < 16; b++) {
        const int bx = ((b >> 2) & 1) * 2 + (b & 1), by = (b >> 3) * 2 + ((b >> 1) & 1);
        for (int k = 0; k < 16; k++)
          pic.luma[(16 * r.mb_y + 4 * by + k / 4) * ls + 16 * r.mb_x + 4 * bx + k % 4] = r.pix[b][k];
      }
      for (int b = 16; b < 24; b++) {
        const int j = (b - 16) & 3;
        std::vector<uint8_t>& plane = b < 20 ? pic.cb : pic.cr;
        for (int k = 0; k < 16; k++)
          plane[(8 * r.mb_y + 4 * (j >> 1) + k / 4) * cs + 8 * r.mb_x + 4 * (j & 1) + k % 4] = r.pix[b][k];
      }
    }

    // the model's picture, the rows of its parity for a field
    const hv::Frame& frame = model->dpb(job.target_dpb);
    cp.filtered = pic;
    const int step = pic.field ? 2 : 1, parity = job.bottom() ? 1 : 0;
    for (int y = 0; y < 16 * pic.height_mbs; y++)
      for (int x = 0; x < ls; x++) cp.filtered.luma[y * ls + x] = frame.y[(step * y + parity) * frame.width + x];
    for (int y = 0; y < 8 * pic.height_mbs; y++)
      for (int x = 0; x < cs; x++) {
        cp.filtered.cb[y * cs + x] = frame.cb[(step * y + parity) * frame.cwidth + x];
        cp.filtered.cr[y * cs + x] = frame.cr[(step * y + parity) * frame.cwidth + x];
      }
    pictures.push_back(std::move(cp));
  }
  return true;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const char* seed = Verilated::commandArgsPlusMatch("seed=");
  if (seed && *seed) rng.seed(static_cast<unsigned>(std::strtoul(seed + 6, nullptr, 0)));
  Vtb_hv_dbf* top = new Vtb_hv_dbf;

  // JPEG pictures of every sampling against a raster image built from the same samples
  if (Verilated::commandArgsPlusMatch("jpeg")[0]) {
    const int status = run_jpeg_cases(top, seed && *seed ? static_cast<unsigned>(std::strtoul(seed + 6, nullptr, 0)) : 1);
    delete top;
    return status;
  }

  Bench bench(top);
  bench.reset();

  // MBAFF frames of the streams named on the command line, against the model's filter
  if (Verilated::commandArgsPlusMatch("mbaff")[0]) {
    const bool golden_only = Verilated::commandArgsPlusMatch("golden_only")[0];
    int streams = 0;
    long frames = 0, failed = 0, golden_differs = 0;
    ClipPicture widest;
    for (int a = 1; a < argc; a++) {
      if (argv[a][0] == '+') continue;
      std::vector<ClipPicture> pictures, mbaff;
      CHECK(load_clip(argv[a], pictures, &mbaff), "cannot read stream %s", argv[a]);
      CHECK(!mbaff.empty(), "no MBAFF frames in stream %s", argv[a]);
      streams++;
      for (ClipPicture& cp : mbaff) {
        dbf::Picture golden = cp.pic;
        dbf::filter_picture(golden);
        long differ = 0;
        for (size_t i = 0; i < golden.luma.size(); i++) differ += golden.luma[i] != cp.filtered.luma[i];
        for (size_t i = 0; i < golden.cb.size(); i++)
          differ += (golden.cb[i] != cp.filtered.cb[i]) + (golden.cr[i] != cp.filtered.cr[i]);
        if (differ) std::printf("ERROR: %s: %ld samples of the reference filter differ from the model\n", cp.cfg.name.c_str(), differ);
        golden_differs += differ != 0;
        frames++;
        if (golden_only) continue;
        const long errors = g_errors;
        cp.cfg.cycles_per_mb = 600;
        // every second frame writes a random crop window, which need not start on a column
        if (frames % 2 == 0) {
          Config& c = cp.cfg;
          c.crop_x = 2 * rnd(8 * c.w);
          c.crop_y = 2 * rnd(8 * c.h);
          c.crop_w = 1 + rnd(16 * c.w - c.crop_x);
          c.crop_h = 1 + rnd(16 * c.h - c.crop_y);
          c.pitch = 16 * ((c.crop_w + 15) / 16 + rnd(3));
        }
        // the run filters the picture again, which must not count twice
        long lines[4];
        std::copy(dbf::mbaff_lines, dbf::mbaff_lines + 4, lines);
        dbf::ref_frame = &cp.frames;
        bench.run(cp.cfg, cp.pic, golden, &cp.filtered);
        dbf::ref_frame = nullptr;
        std::copy(lines, lines + 4, dbf::mbaff_lines);
        failed += g_errors != errors;
        if (cp.pic.width_mbs * cp.pic.height_mbs > widest.pic.width_mbs * widest.pic.height_mbs) widest = cp;
        // a picture cut short leaves the unit busy, so the next one starts from reset
        if (!top->idle) bench.reset();
      }
    }
    std::printf("streams: %d, %ld MBAFF frames, %ld of them wrong, %ld where the reference filter differs from the model\n",
                streams, frames, failed, golden_differs);
    // the widest frame once more without stalls, for the cycles per macroblock
    if (!golden_only && widest.pic.width_mbs) {
      dbf::Picture golden;
      widest.cfg.stall = 0;
      widest.cfg.max_latency = 20;
      widest.cfg.name += "_perf";
      long lines[4];
      std::copy(dbf::mbaff_lines, dbf::mbaff_lines + 4, lines);
      dbf::ref_frame = &widest.frames;
      const long cycles = bench.run(widest.cfg, widest.pic, golden, &widest.filtered);
      dbf::ref_frame = nullptr;
      std::copy(lines, lines + 4, dbf::mbaff_lines);
      std::printf("performance %s: %.1f cycles per macroblock over the picture\n", widest.cfg.name.c_str(),
                  double(cycles) / (widest.pic.width_mbs * widest.pic.height_mbs));
    }
    CHECK(golden_differs == 0, "the reference filter differs from the model");
    std::printf("MBAFF lines on mixed left edges %ld, frame macroblock under a field pair %ld, field macroblock "
                "under a frame pair %ld, between field pairs %ld\n",
                dbf::mbaff_lines[0], dbf::mbaff_lines[1], dbf::mbaff_lines[2], dbf::mbaff_lines[3]);
    CHECK(streams > 0, "no streams given");
    for (int k = 0; k < 4; k++) CHECK(dbf::mbaff_lines[k] > 100, "MBAFF edge %d barely exercised", k);
    delete top;
    std::printf("unit_dbf_mbaff: %s\n", g_errors ? "FAIL" : "PASS");
    return g_errors ? 1 : 0;
  }

  std::vector<Config> cfgs;
  {
    Config c;
    c.name = "tiled_3x3";
    c.w = 3;
    c.h = 3;
    cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "nv12_4x2";
    c.w = 4;
    c.h = 2;
    c.nv12 = true;
    c.pitch = 80;
    cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "nv12_ref_crop_5x3";
    c.w = 5;
    c.h = 3;
    c.nv12 = true;
    c.reference = true;
    c.crop_x = 6;
    c.crop_y = 2;
    c.crop_w = 64;
    c.crop_h = 40;
    c.pitch = 0x1f0;
    c.out_luma = 0x50fc0;
    c.out_chroma = 0x71f80;
    c.cb_off = -3;
    c.cr_off = 4;
    cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "interlaced_crop_9x4";
    c.w = 9;
    c.h = 4;
    c.nv12 = true;
    c.reference = true;
    c.interlaced = true;
    c.crop_x = 18;
    c.crop_y = 4;
    c.crop_w = 117;
    c.crop_h = 55;
    c.pitch = 0x90;
    c.out_luma = 0x5ff00;
    c.target_luma = 0x10f00;
    c.cb_off = 7;
    c.cr_off = -12;
    cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "nv12_width1_1x3";
    c.w = 1;
    c.h = 3;
    c.nv12 = true;
    c.crop_x = 2;
    c.crop_w = 12;
    cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "mono_4x3";
    c.w = 4;
    c.h = 3;
    c.mono = true;
    c.nv12 = true;
    c.reference = true;
    cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "inter_6x4";
    c.w = 6;
    c.h = 4;
    c.inter = true;
    c.nv12 = true;
    c.reference = true;
    c.crop_x = 14;
    c.crop_w = 80;
    cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "random_samples_4x2";
    c.w = 4;
    c.h = 2;
    c.smooth = false;
    cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "engine_clear_5x4";
    c.w = 5;
    c.h = 4;
    c.nv12 = true;
    c.reference = true;
    c.abort_at = 9;
    cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "after_clear_5x4";
    c.w = 5;
    c.h = 4;
    c.nv12 = true;
    c.reference = true;
    c.crop_x = 4;
    cfgs.push_back(c);
  }
  for (int i = 0; i < 30; i++) {
    Config c;
    c.name = "random_" + std::to_string(i);
    c.w = 1 + rnd(12);
    c.h = 1 + rnd(5);
    c.inter = chance(50);
    c.mono = chance(15);
    c.interlaced = chance(30);
    c.nv12 = chance(70);
    c.reference = chance(50);
    c.crop_x = 2 * rnd(8 * c.w);
    c.crop_y = 2 * rnd(8 * c.h);
    c.crop_w = 1 + rnd(16 * c.w - c.crop_x);
    c.crop_h = 1 + rnd(16 * c.h - c.crop_y);
    c.pitch = 16 * ((c.crop_w + 15) / 16 + rnd(3));
    c.out_luma = 0x50000 + 16 * rnd(512);
    c.out_chroma = 0x78000 + 16 * rnd(512);
    c.cb_off = rnd(25) - 12;
    c.cr_off = rnd(25) - 12;
    c.stall = rnd(60);
    cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "perf_tiled_8x4";
    c.w = 8;
    c.h = 4;
    c.stall = 0;
    c.max_latency = 20;
    c.measure = true;
    cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "perf_nv12_ref_8x4";
    c.w = 8;
    c.h = 4;
    c.nv12 = true;
    c.reference = true;
    c.stall = 0;
    c.max_latency = 20;
    c.measure = true;
    cfgs.push_back(c);
  }

  {
    Config c;
    c.name = "inter_bs_cases_10x5";
    c.w = 10;
    c.h = 5;
    c.inter_cases = true;
    c.nv12 = true;
    c.reference = true;
    c.stall = 10;
    cfgs.push_back(c);
  }

  // field pictures, 48 wide and wider, at even and odd CROP_Y and with CROP_Y/2 odd. They draw
  // from a generator of their own so the pictures and stalls of the cases above stay as they were.
  const std::mt19937 frame_sequence = rng;
  rng.seed(rng() ^ 0x6669656cu);
  {
    Config c;
    c.name = "field_top_3x4";
    c.w = 3;
    c.h = 4;
    c.structure = 1;
    c.interlaced = true;
    c.reference = true;
    cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "field_bottom_3x4";
    c.w = 3;
    c.h = 4;
    c.structure = 2;
    c.interlaced = true;
    c.reference = true;
    c.inter = true;
    cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "field_top_crop_9x6";
    c.w = 9;
    c.h = 6;
    c.structure = 1;
    c.interlaced = true;
    c.nv12 = true;
    c.reference = true;
    c.inter = true;
    c.crop_x = 6;
    c.crop_y = 3;
    c.crop_w = 130;
    c.crop_h = 85;
    c.pitch = 0xa0;
    c.out_luma = 0x50ff0;
    cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "field_bottom_crop_9x6";
    c.w = 9;
    c.h = 6;
    c.structure = 2;
    c.interlaced = true;
    c.nv12 = true;
    c.reference = true;
    c.inter = true;
    c.crop_x = 6;
    c.crop_y = 3;
    c.crop_w = 130;
    c.crop_h = 85;
    c.pitch = 0xa0;
    c.out_chroma = 0x70ff0;
    cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "field_top_nv12_12x4";
    c.w = 12;
    c.h = 4;
    c.structure = 1;
    c.interlaced = true;
    c.nv12 = true;
    c.crop_x = 20;
    c.crop_y = 2;
    c.crop_w = 160;
    c.crop_h = 57;
    cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "field_bottom_nv12_12x4";
    c.w = 12;
    c.h = 4;
    c.structure = 2;
    c.interlaced = true;
    c.nv12 = true;
    c.crop_y = 6;
    c.crop_h = 51;
    cfgs.push_back(c);
  }
  for (int i = 0; i < 16; i++) {
    Config c;
    c.name = "field_random_" + std::to_string(i);
    c.w = 3 + rnd(14);
    c.h = 2 * (1 + rnd(4));
    c.structure = 1 + (i & 1);
    c.interlaced = true;
    c.inter = chance(60);
    c.mono = chance(10);
    c.nv12 = chance(70);
    c.reference = chance(50);
    c.crop_x = 2 * rnd(8 * c.w);
    c.crop_y = rnd(16 * c.h);
    c.crop_w = 1 + rnd(16 * c.w - c.crop_x);
    c.crop_h = 1 + rnd(16 * c.h - c.crop_y);
    c.pitch = 16 * ((c.crop_w + 15) / 16 + rnd(3));
    c.out_luma = 0x50000 + 16 * rnd(512);
    c.out_chroma = 0x78000 + 16 * rnd(512);
    c.cb_off = rnd(25) - 12;
    c.cr_off = rnd(25) - 12;
    c.stall = 10 + rnd(50);
    cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "perf_field_ref_8x8";
    c.w = 8;
    c.h = 8;
    c.structure = 1;
    c.interlaced = true;
    c.nv12 = true;
    c.reference = true;
    c.stall = 0;
    c.max_latency = 20;
    c.measure = true;
    cfgs.push_back(c);
  }
  rng = frame_sequence;

  // runs last, so the pictures and stalls of the cases above stay as they were
  {
    Config c;
    c.name = "field_ref_bs_cases_6x4";
    c.w = 6;
    c.h = 4;
    c.structure = 2;
    c.interlaced = true;
    c.inter_cases = true;
    c.nv12 = true;
    c.reference = true;
    c.stall = 10;
    cfgs.push_back(c);
  }

  std::vector<std::string> perf;
  std::vector<dbf::LineTrace> trace;
  for (size_t i = 0; i < cfgs.size(); i++) {
    dbf::Picture pic, golden;
    const std::vector<InterCase>& cases = cfgs[i].structure ? field_ref_cases() : inter_cases();
    if (cfgs[i].inter_cases) {
      Config picture_cfg = cfgs[i];
      if (picture_cfg.structure) picture_cfg.h /= 2;
      make_inter_cases(picture_cfg, cases, pic);
      pic.field = picture_cfg.structure != 0;
      trace.clear();
      dbf::line_trace = &trace;
    } else {
      Config picture_cfg = cfgs[i];
      if (picture_cfg.structure) picture_cfg.h /= 2;
      make_picture(picture_cfg, pic);
      pic.field = picture_cfg.structure != 0;
    }
    const long cycles = bench.run(cfgs[i], pic, golden);
    dbf::line_trace = nullptr;
    if (cfgs[i].inter_cases) check_inter_cases(cases, trace);
    if (cfgs[i].measure) {
      char line[160];
      std::snprintf(line, sizeof line, "performance %s: %.1f cycles per macroblock over the picture",
                    cfgs[i].name.c_str(), double(cycles) / (cfgs[i].w * pic.height_mbs));
      perf.push_back(line);
    }
    if (i == 2) bench.eng_clear();
    // a JPEG picture between two H.264 pictures, each starting from the state the other left
    if (i == 1) {
      const long errors = run_jpeg_between(top);
      CHECK(errors == 0, "the JPEG picture between H.264 pictures failed with %ld errors", errors);
    }
  }

  // MPEG-2 pictures, with H.264 and JPEG pictures between them on the same instance. They draw
  // from a generator of their own, and the streams below find the generator as it was.
  const std::mt19937 main_sequence = rng;
  rng.seed(0x6d706732u);
  std::vector<Config> m2_cfgs;
  {
    Config c;
    c.name = "m2_tiled_5x3";
    c.mpeg2 = true;
    c.w = 5;
    c.h = 3;
    m2_cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "m2_nv12_ref_crop_9x4";
    c.mpeg2 = true;
    c.inter = true;
    c.w = 9;
    c.h = 4;
    c.nv12 = true;
    c.reference = true;
    c.crop_x = 6;
    c.crop_y = 2;
    c.crop_w = 121;
    c.crop_h = 57;
    c.pitch = 0x90;
    c.out_luma = 0x50ff0;
    m2_cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "h264_between_m2_4x3";
    c.w = 4;
    c.h = 3;
    c.inter = true;
    c.nv12 = true;
    c.reference = true;
    m2_cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "m2_interlaced_nv12_7x4";
    c.mpeg2 = true;
    c.inter = true;
    c.w = 7;
    c.h = 4;
    c.interlaced = true;
    c.nv12 = true;
    c.reference = true;
    c.crop_x = 2;
    c.crop_y = 4;
    c.crop_w = 100;
    c.crop_h = 60;
    m2_cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "m2_field_top_6x4";
    c.mpeg2 = true;
    c.inter = true;
    c.w = 6;
    c.h = 4;
    c.structure = 1;
    c.interlaced = true;
    c.reference = true;
    m2_cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "m2_field_bottom_crop_6x4";
    c.mpeg2 = true;
    c.inter = true;
    c.w = 6;
    c.h = 4;
    c.structure = 2;
    c.interlaced = true;
    c.nv12 = true;
    c.reference = true;
    c.crop_x = 10;
    c.crop_y = 3;
    c.crop_w = 80;
    c.crop_h = 57;
    c.pitch = 0x60;
    m2_cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "m2_field_top_nv12_only_10x2";
    c.mpeg2 = true;
    c.w = 10;
    c.h = 2;
    c.structure = 1;
    c.interlaced = true;
    c.nv12 = true;
    c.crop_y = 6;
    c.crop_h = 25;
    m2_cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "m2_engine_clear_6x4";
    c.mpeg2 = true;
    c.inter = true;
    c.w = 6;
    c.h = 4;
    c.nv12 = true;
    c.reference = true;
    c.abort_at = 10;
    m2_cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "m2_width1_1x3";
    c.mpeg2 = true;
    c.w = 1;
    c.h = 3;
    c.nv12 = true;
    c.reference = true;
    c.crop_x = 2;
    c.crop_w = 12;
    m2_cfgs.push_back(c);
  }
  for (int i = 0; i < 16; i++) {
    Config c;
    c.name = "m2_random_" + std::to_string(i);
    c.mpeg2 = true;
    c.inter = chance(70);
    c.w = 1 + rnd(14);
    c.structure = chance(40) ? 1 + rnd(2) : 0;
    c.h = c.structure ? 2 * (1 + rnd(4)) : 1 + rnd(6);
    c.interlaced = c.structure != 0 || chance(50);
    c.nv12 = chance(70);
    c.reference = chance(50);
    c.crop_x = 2 * rnd(8 * c.w);
    c.crop_y = rnd(16 * c.h);
    c.crop_w = 1 + rnd(16 * c.w - c.crop_x);
    c.crop_h = 1 + rnd(16 * c.h - c.crop_y);
    c.pitch = 16 * ((c.crop_w + 15) / 16 + rnd(3));
    c.out_luma = 0x50000 + 16 * rnd(512);
    c.out_chroma = 0x78000 + 16 * rnd(512);
    c.stall = rnd(60);
    m2_cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "h264_after_m2_field_5x4";
    c.w = 5;
    c.h = 4;
    c.structure = 2;
    c.interlaced = true;
    c.inter = true;
    c.nv12 = true;
    c.reference = true;
    m2_cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "perf_m2_tiled_8x4";
    c.mpeg2 = true;
    c.inter = true;
    c.w = 8;
    c.h = 4;
    c.stall = 0;
    c.max_latency = 20;
    c.measure = true;
    m2_cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "perf_m2_nv12_ref_8x4";
    c.mpeg2 = true;
    c.inter = true;
    c.w = 8;
    c.h = 4;
    c.nv12 = true;
    c.reference = true;
    c.stall = 0;
    c.max_latency = 20;
    c.measure = true;
    m2_cfgs.push_back(c);
  }
  {
    Config c;
    c.name = "perf_m2_field_nv12_ref_8x8";
    c.mpeg2 = true;
    c.inter = true;
    c.w = 8;
    c.h = 8;
    c.structure = 1;
    c.interlaced = true;
    c.nv12 = true;
    c.reference = true;
    c.stall = 0;
    c.max_latency = 20;
    c.measure = true;
    m2_cfgs.push_back(c);
  }
  int m2_pictures = 0;
  for (size_t i = 0; i < m2_cfgs.size(); i++) {
    dbf::Picture pic, golden;
    Config picture_cfg = m2_cfgs[i];
    if (picture_cfg.structure) picture_cfg.h /= 2;
    make_picture(picture_cfg, pic);
    pic.field = picture_cfg.structure != 0;
    const long cycles = bench.run(m2_cfgs[i], pic, golden);
    m2_pictures += m2_cfgs[i].mpeg2;
    if (m2_cfgs[i].measure) {
      char line[160];
      std::snprintf(line, sizeof line, "performance %s: %.1f cycles per macroblock over the picture",
                    m2_cfgs[i].name.c_str(), double(cycles) / (m2_cfgs[i].w * pic.height_mbs));
      perf.push_back(line);
    }
    // a JPEG picture between two MPEG-2 pictures
    if (i == 1) {
      const long errors = run_jpeg_between(top);
      CHECK(errors == 0, "the JPEG picture between MPEG-2 pictures failed with %ld errors", errors);
    }
  }

  // MPEG-2 pictures of the model's streams
  long m2_clip_pictures = 0, m2_clip_fields = 0;
  for (int a = 1; a < argc; a++) {
    const std::string arg = argv[a];
    if (arg.rfind("+m2v=", 0) != 0) continue;
    std::vector<ClipPicture> pictures;
    CHECK(load_m2_clip(arg.substr(5), pictures), "cannot decode MPEG-2 stream %s", arg.c_str() + 5);
    CHECK(!pictures.empty(), "no pictures in MPEG-2 stream %s", arg.c_str() + 5);
    for (ClipPicture& cp : pictures) {
      dbf::Picture golden;
      bench.run(cp.cfg, cp.pic, golden, &cp.filtered);
      m2_clip_pictures++;
      m2_clip_fields += cp.pic.field;
    }
  }
  std::printf("MPEG-2: %d pictures of the bench, %ld pictures of the model's streams, %ld of them fields\n",
              m2_pictures, m2_clip_pictures, m2_clip_fields);
  rng = main_sequence;

  // pictures of the streams named on the command line, against the model's filter
  int streams = 0;
  long clip_pictures = 0, clip_fields = 0;
  for (int a = 1; a < argc; a++) {
    if (argv[a][0] == '+') continue;
    std::vector<ClipPicture> pictures;
    CHECK(load_clip(argv[a], pictures, nullptr), "cannot read stream %s", argv[a]);
    CHECK(!pictures.empty(), "no pictures in stream %s", argv[a]);
    streams++;
    for (ClipPicture& cp : pictures) {
      dbf::Picture golden;
      dbf::ref_frame = &cp.frames;
      bench.run(cp.cfg, cp.pic, golden, &cp.filtered);
      dbf::ref_frame = nullptr;
      clip_pictures++;
      clip_fields += cp.pic.field;
    }
  }
  std::printf("streams: %d, %ld pictures, %ld of them fields\n", streams, clip_pictures, clip_fields);
  std::printf("field picture lines decided by bS 3 on horizontal edges %ld, by the field vector limit %ld, by the "
              "field parity of a reference %ld\n",
              dbf::field_rule_lines[0], dbf::field_rule_lines[1], dbf::field_rule_lines[2]);
  if (streams) {
    for (int k = 0; k < 3; k++) CHECK(dbf::field_rule_lines[k] > 100, "field rule %d barely exercised", k);
  }

  for (const std::string& line : perf) std::printf("%s\n", line.c_str());
  std::printf("edge lines per bS in the reference: %ld %ld %ld %ld %ld\n", dbf::bs_lines[0], dbf::bs_lines[1],
              dbf::bs_lines[2], dbf::bs_lines[3], dbf::bs_lines[4]);
  for (int b = 0; b < 5; b++) CHECK(dbf::bs_lines[b] > 100, "bS %d barely exercised", b);

  delete top;
  if (g_errors) {
    std::printf("unit_dbf: FAIL (%ld errors)\n", g_errors);
    return 1;
  }
  std::printf("unit_dbf: PASS\n");
  return 0;
}
