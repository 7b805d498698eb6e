#include <algorithm>
#include <cstring>
#include <functional>
#include <memory>
#include <set>

#include "tb_cmd.h"

using namespace tb;

namespace {

constexpr uint64_t ADDR_MASK = (1ull << 40) - 1;

// words of a reference table that the block reads and forwards
constexpr int REF_WORDS = 416;

uint64_t addr40(uint32_t lo, uint32_t hi) { return (static_cast<uint64_t>(hi & 0xFF) << 32) | lo; }

// jpeg table words, the quantisation tables then the huffman tables
constexpr int QUANT_WORDS = 64;
constexpr int HUFF_WORDS = 512;

// table identifiers of tbl_wr_t
constexpr uint32_t TBL_ID_QUANT = 1;
constexpr uint32_t TBL_ID_HUFF = 2;

bool is_jpeg(const std::array<uint32_t, 64>& d) { return (d[HV_D_CTRL] & 3) == HV_STD_JPEG; }

bool is_mpeg2(const std::array<uint32_t, 64>& d) { return (d[HV_D_CTRL] & 3) == HV_STD_MPEG2; }

// a jpeg or mpeg-2 picture takes one entry of its list, an i slice from macroblock 0
bool whole_picture_entry(const std::array<uint32_t, 64>& d) { return is_jpeg(d) || is_mpeg2(d); }

// mpeg-2 quantiser matrices, intra then non-intra
constexpr int M2_QUANT_WORDS = 32;

// slice_type_e of picture_coding_type minus 1 (I, P, B)
constexpr uint32_t M2_CODING_TYPE[3] = {HV_SLICE_I, HV_SLICE_P, HV_SLICE_B};

// mpeg2_cfg_t flags as flattened by the testbench: intra_dc_precision, q_scale_type, alternate_scan,
// intra_vlc_format, frame_pred_frame_dct, concealment_motion_vectors, top_field_first, second_field
uint32_t m2_flags(const std::array<uint32_t, 64>& d) {
  uint32_t std0 = d[HV_D_STD0];
  uint32_t v = ((std0 >> 2) & 3) << 7;
  for (int bit = 4; bit <= 10; ++bit) v |= ((std0 >> bit) & 1) << (10 - bit);
  return v;
}

// f_code[s][t] at bit 4 * (2s + t)
uint32_t m2_f_code(const std::array<uint32_t, 64>& d) {
  uint32_t v = 0;
  for (int s = 0; s < 2; ++s)
    for (int t = 0; t < 2; ++t) v |= ((d[HV_D_STD0] >> (16 + 8 * s + 4 * t)) & 15) << (4 * (2 * s + t));
  return v;
}

uint32_t jpeg_sampling(const std::array<uint32_t, 64>& d) { return (d[HV_D_STD0] >> 2) & 3; }

// mcu grid: the crop window rounded up to 8x8, 16x16 (4:2:0) or 16x8 (4:2:2) pixels
struct Grid {
  uint32_t cols, rows;
};

Grid jpeg_grid(const std::array<uint32_t, 64>& d) {
  uint32_t sampling = jpeg_sampling(d);
  uint32_t cw = d[HV_D_CROP_WH] & 0x1FFF, ch = (d[HV_D_CROP_WH] >> 16) & 0x1FFF;
  uint32_t mcu_w = (sampling == HV_CHROMA_420 || sampling == HV_CHROMA_422) ? 16 : 8;
  uint32_t mcu_h = (sampling == HV_CHROMA_420) ? 16 : 8;
  return {(cw + mcu_w - 1) / mcu_w, (ch + mcu_h - 1) / mcu_h};
}

// jpeg fields of pic_cfg_t as packed: components, restart interval, tables of components 2 to 0
uint32_t jpeg_fields(const std::array<uint32_t, 64>& d) {
  uint32_t v = ((d[HV_D_STD0] & 3) << 28) | ((d[HV_D_STD1] & 0xFFFF) << 12);
  for (int c = 0; c < 3; ++c) {
    uint32_t byte = (d[HV_D_STD2] >> (8 * c)) & 0xFF;
    v |= (byte & 3) << (6 + 2 * c);
    v |= ((byte >> 2) & 1) << (3 + c);
    v |= ((byte >> 3) & 1) << c;
  }
  return v;
}

struct Expected {
  int code;
  uint32_t mbs;
  uint32_t concealed;
  int alt_code;  // a second acceptable code, or -1
};

// status code from the priority order of the specification
int priority_code(bool desc, bool unsup, bool aborted, bool axi, bool fence, bool concealed) {
  if (desc) return HV_CODE_DESC_ERROR;
  if (unsup) return HV_CODE_UNSUPPORTED;
  if (aborted) return HV_CODE_ABORTED;
  if (axi) return HV_CODE_AXI_ERROR;
  if (fence) return HV_CODE_FENCE_ERROR;
  if (concealed) return HV_CODE_CONCEALED;
  return HV_CODE_OK;
}

class Bench {
 public:
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vhv_cmd_tb> top;
  Rng rng;
  Memory mem;
  ReadPort port;
  Pipeline pipe;
  std::array<StreamModel, 16> streams;
  bool in_reset = false;
  bool avc = false;  // the avc build, which leaves MPEG-2 out
  uint64_t alloc_next = 0x10'0000'0000ull;

  // apb requester
  enum ApbState { APB_IDLE, APB_SETUP, APB_ACCESS, APB_DONE };
  ApbState apb_state = APB_IDLE;
  bool apb_write = false;
  uint32_t apb_addr = 0, apb_wdata = 0, apb_strb = 0xF;
  uint32_t apb_rdata = 0;
  bool apb_err = false;
  int apb_waits = 0;

  // observations
  std::vector<std::array<uint32_t, 3>> tbl_words;
  int invalidates = 0;
  bool after_eng_clear = false;
  std::vector<int> start_streams;
  Pic* inflight = nullptr;
  uint64_t pushes_total = 0;
  uint64_t cov_pop_push = 0;
  uint64_t cov_irq_set_clear = 0;
  uint32_t irq_model = 0;
  bool irq_model_valid = false;
  bool push_code_fence = false;
  bool drain_seen = false;
  uint64_t drain_min = 0;
  uint64_t eng_clears = 0;
  bool first_slice_pending = false;
  uint64_t last_tbl_cycle = 0;
  uint64_t prev_quiesce = 0;
  bool prev_quiesce_valid = false;
  bool quiesce_next_ready = false;
  std::vector<uint64_t> lat_slice, lat_tbl;

  // reference table words and slice notices of hv_mvp, per slot since its last slice
  std::array<std::vector<std::array<uint32_t, 2>>, 4> ref_words;
  std::array<bool, 4> mvp_notice_valid{};
  std::array<uint32_t, 4> mvp_notice_word{};
  uint64_t ref_tables_checked = 0;
  uint64_t jpeg_started = 0;
  uint64_t mpeg2_started = 0;

  explicit Bench(uint64_t seed) : rng(seed) {
    ctx = std::make_unique<VerilatedContext>();
    top = std::make_unique<Vhv_cmd_tb>(ctx.get());
    port.mem = &mem;
    port.rng = &rng;
    pipe.rng = &rng;
    top->clk = 0;
    top->rst_n = 1;
    top->psel = 0;
    top->penable = 0;
    top->fence_sel = 0;
    top->eval();
  }

  // one clock cycle: drive inputs, sample handshakes before the edge, then the edge
  void tick() {
    top->clk = 0;
    port.drain = top->mif_drain;
    if (top->mif_drain && !drain_seen) {
      drain_seen = true;
      pipe.drain_busy_until = g_cycle + drain_min + rng.u(0, 40);
    }
    if (!top->mif_drain) drain_seen = false;
    port.drive(top.get());
    pipe.drive(top.get(), port);
    apb_drive();
    top->eval();
    sample();
    top->clk = 1;
    top->eval();
    ++g_cycle;
  }

  void run(uint64_t n) {
    for (uint64_t i = 0; i < n; ++i) tick();
  }

  bool run_until(const std::function<bool()>& pred, uint64_t limit, const char* what) {
    for (uint64_t i = 0; i < limit; ++i) {
      if (pred()) return true;
      tick();
    }
    fail("timeout waiting for %s", what);
    return false;
  }

  // apb

  void apb_drive() {
    switch (apb_state) {
      case APB_SETUP:
      case APB_ACCESS:
        top->psel = 1;
        top->penable = (apb_state == APB_ACCESS) ? 1 : 0;
        top->paddr = apb_addr;
        top->pwrite = apb_write ? 1 : 0;
        top->pwdata = apb_wdata;
        top->pstrb = apb_strb;
        break;
      default:
        top->psel = 0;
        top->penable = 0;
        top->paddr = static_cast<uint16_t>(rng.u(0, 0xFFFF));
        top->pwdata = static_cast<uint32_t>(rng.u(0, 0xFFFFFFFF));
        break;
    }
  }

  void apb_sample() {
    if (apb_state == APB_SETUP) {
      apb_state = APB_ACCESS;
      apb_waits = 0;
    } else if (apb_state == APB_ACCESS) {
      if (top->pready) {
        apb_rdata = top->prdata;
        apb_err = top->pslverr;
        apb_state = APB_DONE;
        TB_CHECK(apb_waits <= 8, "apb access to %04x took %d wait states", apb_addr, apb_waits);
      } else {
        ++apb_waits;
      }
    }
  }

  uint32_t apb(bool write, uint32_t addr, uint32_t data, bool* err, uint32_t strb = 0xF) {
    apb_write = write;
    apb_addr = addr;
    apb_wdata = data;
    apb_strb = strb;
    apb_state = APB_SETUP;
    uint64_t guard = 0;
    while (apb_state != APB_DONE) {
      tick();
      if (++guard > 100) {
        fail("apb access to %04x never completed", addr);
        break;
      }
    }
    apb_state = APB_IDLE;
    if (err) *err = apb_err;
    return apb_rdata;
  }

  uint32_t rd(uint32_t addr) {
    bool err = false;
    uint32_t v = apb(false, addr, 0, &err);
    TB_CHECK(!err, "unexpected pslverr on read of %04x", addr);
    return v;
  }
  void wr(uint32_t addr, uint32_t v) {
    bool err = false;
    apb(true, addr, v, &err);
    TB_CHECK(!err, "unexpected pslverr on write of %04x", addr);
  }
  bool wr_err(uint32_t addr, uint32_t v, uint32_t strb = 0xF) {
    bool err = false;
    apb(true, addr, v, &err, strb);
    return err;
  }
  bool rd_err(uint32_t addr, uint32_t* v) {
    bool err = false;
    *v = apb(false, addr, 0, &err);
    return err;
  }

  // sampling before each edge

  void sample() {
    if (in_reset) {
      TB_CHECK(!top->pready && !top->irq && !top->rd_req_valid, "outputs active during reset");
      return;
    }
    port.sample(top.get());
    apb_sample();

    if (top->tbl_wr_valid) {
      tbl_words.push_back({top->tbl_wr_id, top->tbl_wr_addr, top->tbl_wr_data});
      last_tbl_cycle = g_cycle;
    }
    if (top->mcf_invalidate) ++invalidates;
    if (top->ref_wr_valid) ref_words[top->ref_wr_slot].push_back({top->ref_wr_addr, top->ref_wr_data});
    if (top->mvp_slice_valid) {
      TB_CHECK(!mvp_notice_valid[top->mvp_slice_slot], "second slice notice for slot %d", top->mvp_slice_slot);
      mvp_notice_valid[top->mvp_slice_slot] = true;
      mvp_notice_word[top->mvp_slice_slot] = top->mvp_slice_word;
    }

    if (top->eng_clear) {
      ++eng_clears;
      TB_CHECK(top->mif_drain, "engine clear without drain");
      TB_CHECK(port.idle(), "engine clear with reads outstanding");
      if (inflight && !inflight->completed) inflight->eng_aborted = true;
      pipe.reset();
      tbl_words.clear();
      for (auto& w : ref_words) w.clear();
      mvp_notice_valid.fill(false);
      after_eng_clear = true;
      first_slice_pending = false;
    }

    if (top->slice_valid && first_slice_pending) {
      first_slice_pending = false;
      // only switches whose next picture was prefetched before the quiesce point
      auto rd_it = inflight ? port.last_read.find(inflight->desc_addr) : port.last_read.end();
      bool prefetched = rd_it != port.last_read.end() && rd_it->second < prev_quiesce;
      if (prev_quiesce_valid && quiesce_next_ready && prefetched) {
        lat_slice.push_back(g_cycle - prev_quiesce);
        lat_tbl.push_back(last_tbl_cycle - prev_quiesce);
      }
      prev_quiesce_valid = false;
    }
    if (top->slice_valid && top->slice_ready) take_slice();

    if (top->pic_start) handle_start();

    if (top->probe_push_valid) handle_push(top->probe_push_stream);
    if (top->probe_pop_valid && top->probe_push_valid && top->probe_pop_stream == top->probe_push_stream &&
        top->probe_pop_count != 0) {
      ++cov_pop_push;
    }
    if (pipe.quiesce_seen && pipe.quiesce_cycle == g_cycle) quiesce_next_ready = top->probe_next_ready;

    // interrupt status: set wins over a clear of the same bit
    uint32_t set = 0;
    if (top->probe_push_valid) {
      set |= 1u << top->probe_push_stream;
      if (push_code_fence) set |= 1u << 16;
    }
    if (set & top->probe_irq_clear) ++cov_irq_set_clear;
    if (irq_model_valid) {
      TB_CHECK(top->probe_irq_status == irq_model, "irq status %05x, model %05x", top->probe_irq_status,
               irq_model);
    }
    irq_model = (irq_model & ~top->probe_irq_clear) | set;
    irq_model_valid = true;
    push_code_fence = false;
  }

  // expected record of a completed picture
  Expected expected(const Pic& p) {
    if (!p.started) {
      if (p.close_pending) {
        return {HV_CODE_ABORTED, 0, 0, p.static_code != HV_CODE_OK ? p.static_code : -1};
      }
      return {p.static_code, 0, 0, -1};
    }
    if (p.eng_aborted) {
      return {priority_code(false, false, true, false, false, false), p.pic_mbs, 0, -1};
    }
    // a slice-entry read error during decoding conceals the slice and marks the picture
    // and so does a reference-table read error
    bool entry_read_error = false;
    for (size_t i = 0; i < read_entries(p); ++i) {
      if (i >= 4 && mem.hits_error(p.list_addr + 32 * i, 32)) entry_read_error = true;
      if (table_error(p, i)) entry_read_error = true;
    }
    int code = priority_code(false, false, false, p.axi_seen || entry_read_error, p.fence_seen,
                             p.parse_error || p.vector_seen);
    return {code, p.pic_mbs, p.concealed, -1};
  }

  void handle_push(int s) {
    StreamModel& sm = streams[s];
    ++pushes_total;
    if (sm.pushes >= sm.pics.size()) {
      fail("completion pushed for stream %d sequence %u that was never submitted", s, sm.pushes);
      return;
    }
    Pic& p = sm.pics[sm.pushes++];
    TB_CHECK(!p.completed, "stream %d sequence %u completed twice", s, p.seq);
    p.completed = true;
    p.push_cycle = g_cycle;
    Expected e = expected(p);
    push_code_fence = (e.code == HV_CODE_FENCE_ERROR);
    if (p.started) {
      TB_CHECK(inflight == &p, "stream %d sequence %u completed but is not the picture in flight", s, p.seq);
      if (!p.eng_aborted) {
        TB_CHECK(pipe.done_sent && pipe.result_sent, "stream %d sequence %u completed before done and result",
                 s, p.seq);
        if (pipe.quiesce_seen) {
          prev_quiesce = pipe.quiesce_cycle;
          prev_quiesce_valid = true;
        }
      }
      inflight = nullptr;
    } else {
      // a prefetched picture that failed waits for the picture in flight, close aborts do not
      TB_CHECK(inflight == nullptr || p.close_pending, "stream %d sequence %u completed while a picture is in flight",
               s, p.seq);
      TB_CHECK(e.code != HV_CODE_OK, "stream %d sequence %u completed without starting", s, p.seq);
    }
  }

  void handle_start() {
    int s = top->cfg_stream;
    uint32_t seq = top->cfg_seq;
    StreamModel& sm = streams[s];
    if (!sm.open || seq >= sm.pics.size()) {
      fail("start of unknown picture stream %d sequence %u", s, seq);
      return;
    }
    Pic& p = sm.pics[seq];
    TB_CHECK(!p.started, "stream %d sequence %u started twice", s, seq);
    TB_CHECK(p.static_code == HV_CODE_OK, "stream %d sequence %u started with status %d", s, seq,
             p.static_code);
    TB_CHECK(!p.close_pending, "stream %d sequence %u started after close", s, seq);
    TB_CHECK(sm.pushes == seq, "stream %d sequence %u started out of ring order", s, seq);
    TB_CHECK(inflight == nullptr, "start while another picture is in flight");
    TB_CHECK(invalidates == 1 || (after_eng_clear && invalidates >= 1), "%d cache invalidates before start",
             invalidates);
    invalidates = 0;
    after_eng_clear = false;
    check_cfg(p, sm);
    check_table(p);
    tbl_words.clear();
    p.started = true;
    p.start_cycle = g_cycle;
    inflight = &p;
    start_streams.push_back(s);
    pipe.start(&p);
    first_slice_pending = true;
  }

  void check_cfg(const Pic& p, const StreamModel& sm) {
    const auto& d = p.desc;
    uint32_t ctrl = d[HV_D_CTRL];
    uint32_t w = d[HV_D_SIZE] & 0x1FF, h = (d[HV_D_SIZE] >> 16) & 0x1FF;
    uint32_t target = (ctrl >> 16) & 0x1F;
    uint64_t base = sm.dpb[target];
    uint32_t flags = 0;
    flags |= ((sm.cfg >> 3) & 1) << 1;
    flags |= ((ctrl >> 4) & 1) << 2;
    flags |= ((ctrl >> 5) & 1) << 3;
    flags |= ((ctrl >> 6) & 1) << 4;
    flags |= ((ctrl >> 7) & 1) << 5;
    flags |= ((ctrl >> 10) & 1) << 6;
    flags |= ((ctrl >> 11) & 3) << 7;
    flags |= ((ctrl >> 13) & 1) << 9;
    flags |= ((ctrl >> 14) & 1) << 10;
    flags |= ((sm.cfg >> 2) & 1) << 11;
    // an mpeg-2 picture keeps the interlace, reference, concealment and output flags only
    bool mpeg2 = is_mpeg2(d);
    if (mpeg2) flags &= (1u << 1) | (1u << 2) | (1u << 10) | (1u << 11);
    uint32_t crop_x = d[HV_D_CROP_XY] & 0x1FFF, crop_y = (d[HV_D_CROP_XY] >> 16) & 0x1FFF;
    uint32_t crop_w = d[HV_D_CROP_WH] & 0x1FFF, crop_h = (d[HV_D_CROP_WH] >> 16) & 0x1FFF;
    uint64_t out_luma = addr40(d[HV_D_OUT_LUMA_LO], d[HV_D_OUT_LUMA_HI]);
    uint64_t out_chroma = addr40(d[HV_D_OUT_CHROMA_LO], d[HV_D_OUT_CHROMA_HI]);
    uint32_t pitch = d[HV_D_OUT_PITCH] & 0xFFFF;

    auto eq = [&](const char* name, uint64_t got, uint64_t want) {
      TB_CHECK(got == want, "stream %d seq %u pic_cfg.%s %llx, expected %llx", p.stream, p.seq, name,
               (unsigned long long)got, (unsigned long long)want);
    };
    if (is_jpeg(d)) {
      check_jpeg_cfg(p, eq);
      return;
    }
    eq("standard", top->cfg_standard, ctrl & 3);
    eq("structure", top->cfg_structure, (ctrl >> 2) & 3);
    eq("chroma", top->cfg_chroma, mpeg2 ? HV_CHROMA_420 : (ctrl >> 8) & 3);
    eq("flags", top->cfg_flags, flags);
    eq("cb_qp_offset", top->cfg_cb_qp_offset, mpeg2 ? 0 : d[HV_D_QP_OFFSET] & 0x1F);
    eq("cr_qp_offset", top->cfg_cr_qp_offset, mpeg2 ? 0 : (d[HV_D_QP_OFFSET] >> 8) & 0x1F);
    eq("width_mbs", top->cfg_width_mbs, w);
    eq("height_mbs", top->cfg_height_mbs, h);
    eq("pic_mbs", top->cfg_pic_mbs, p.pic_mbs);
    eq("target_dpb", top->cfg_target_dpb, target);
    eq("target.luma", top->cfg_target_luma, base);
    eq("target.chroma", top->cfg_target_chroma, (base + HV_DPB_CHROMA_OFFSET(sm.width, sm.height)) & ADDR_MASK);
    eq("target.motion", top->cfg_target_motion, (base + HV_DPB_MOTION_OFFSET(sm.width, sm.height)) & ADDR_MASK);
    eq("target.scratch", top->cfg_target_scratch,
       (base + HV_DPB_SCRATCH_OFFSET(sm.width, sm.height)) & ADDR_MASK);
    eq("conceal_ref_dpb", top->cfg_conceal_ref_dpb, (ctrl >> 21) & 0x1F);
    eq("out_luma", top->cfg_out_luma, out_luma);
    eq("out_chroma", top->cfg_out_chroma, out_chroma);
    eq("out_pitch", top->cfg_out_pitch, pitch);
    eq("crop_x", top->cfg_crop_x, crop_x);
    eq("crop_y", top->cfg_crop_y, crop_y);
    eq("crop_width", top->cfg_crop_width, crop_w);
    eq("crop_height", top->cfg_crop_height, crop_h);
    eq("poc", top->cfg_poc, mpeg2 ? 0 : d[HV_D_POC]);
    eq("col_valid", top->cfg_col_valid, mpeg2 ? 0 : (d[HV_D_COLOC] >> 7) & 1);
    eq("col_dpb", top->cfg_col_dpb, mpeg2 ? 0 : d[HV_D_COLOC] & 0x1F);
    eq("jpeg", top->cfg_jpeg, 0);
    uint32_t coded = d[HV_D_STD0] & 3;
    eq("mpeg2.coding_type", top->cfg_m2_coding_type, mpeg2 && coded < 3 ? M2_CODING_TYPE[coded] : 0);
    eq("mpeg2 flags", top->cfg_m2_flags, mpeg2 ? m2_flags(d) : 0);
    eq("mpeg2.f_code", top->cfg_m2_f_code, mpeg2 ? m2_f_code(d) : 0);
    eq("mpeg2.forward_dpb", top->cfg_m2_forward_dpb, mpeg2 ? d[HV_D_REFS] & 0x1F : 0);
    eq("mpeg2.backward_dpb", top->cfg_m2_backward_dpb, mpeg2 ? (d[HV_D_REFS] >> 8) & 0x1F : 0);
    if (mpeg2) ++mpeg2_started;

    uint32_t n_dpb = (sm.cfg >> 4) & 0x1F;
    eq("fence.dpb_valid", top->fence_dpb_valid, (1u << n_dpb) - 1);
    for (uint32_t i = 0; i < n_dpb; ++i) {
      top->fence_sel = i;
      top->eval();
      eq("fence.dpb_base", top->fence_dpb_base, sm.dpb[i]);
    }
    eq("fence.dpb_size", top->fence_dpb_size, HV_DPB_BYTES(sm.width, sm.height));
    bool nv12 = (sm.cfg & HV_S_CFG_OUT_NV12) != 0;
    eq("fence.out_valid", top->fence_out_valid, nv12 ? 1 : 0);
    if (nv12) {
      eq("fence.out_luma_base", top->fence_out_luma_base, out_luma);
      eq("fence.out_luma_end", top->fence_out_luma_end, (out_luma + uint64_t(pitch) * crop_h) & ADDR_MASK);
      eq("fence.out_chroma_base", top->fence_out_chroma_base, out_chroma);
      eq("fence.out_chroma_end", top->fence_out_chroma_end,
         (out_chroma + uint64_t(pitch) * ((crop_h + 1) / 2)) & ADDR_MASK);
    }
  }

  // a jpeg picture has its mcu grid, raster output and no dpb buffer or h.264 field
  template <typename Eq>
  void check_jpeg_cfg(const Pic& p, Eq& eq) {
    const auto& d = p.desc;
    Grid g = jpeg_grid(d);
    uint32_t crop_w = d[HV_D_CROP_WH] & 0x1FFF, crop_h = (d[HV_D_CROP_WH] >> 16) & 0x1FFF;
    uint64_t out_luma = addr40(d[HV_D_OUT_LUMA_LO], d[HV_D_OUT_LUMA_HI]);
    uint64_t out_chroma = addr40(d[HV_D_OUT_CHROMA_LO], d[HV_D_OUT_CHROMA_HI]);
    uint32_t pitch = d[HV_D_OUT_PITCH] & 0xFFFF;
    uint32_t sampling = jpeg_sampling(d);
    eq("standard", top->cfg_standard, HV_STD_JPEG);
    eq("structure", top->cfg_structure, HV_STRUCT_FRAME);
    eq("chroma", top->cfg_chroma, sampling);
    eq("flags", top->cfg_flags, 1u << 11);
    eq("cb_qp_offset", top->cfg_cb_qp_offset, 0);
    eq("cr_qp_offset", top->cfg_cr_qp_offset, 0);
    eq("width_mbs", top->cfg_width_mbs, g.cols);
    eq("height_mbs", top->cfg_height_mbs, g.rows);
    eq("pic_mbs", top->cfg_pic_mbs, g.cols * g.rows);
    eq("target_dpb", top->cfg_target_dpb, 0);
    eq("target.luma", top->cfg_target_luma, 0);
    eq("target.chroma", top->cfg_target_chroma, 0);
    eq("target.motion", top->cfg_target_motion, 0);
    eq("target.scratch", top->cfg_target_scratch, 0);
    eq("conceal_ref_dpb", top->cfg_conceal_ref_dpb, 0);
    eq("out_luma", top->cfg_out_luma, out_luma);
    eq("out_chroma", top->cfg_out_chroma, out_chroma);
    eq("out_pitch", top->cfg_out_pitch, pitch);
    eq("crop_x", top->cfg_crop_x, 0);
    eq("crop_y", top->cfg_crop_y, 0);
    eq("crop_width", top->cfg_crop_width, crop_w);
    eq("crop_height", top->cfg_crop_height, crop_h);
    eq("poc", top->cfg_poc, 0);
    eq("col_valid", top->cfg_col_valid, 0);
    eq("col_dpb", top->cfg_col_dpb, 0);
    eq("jpeg", top->cfg_jpeg, jpeg_fields(d));
    eq("mpeg2.coding_type", top->cfg_m2_coding_type, 0);
    eq("mpeg2 flags", top->cfg_m2_flags, 0);
    eq("mpeg2.f_code", top->cfg_m2_f_code, 0);
    eq("mpeg2.forward_dpb", top->cfg_m2_forward_dpb, 0);
    eq("mpeg2.backward_dpb", top->cfg_m2_backward_dpb, 0);
    ++jpeg_started;

    // output planes only, the chroma plane at the rows of the sampling
    eq("fence.dpb_valid", top->fence_dpb_valid, 0);
    for (uint32_t i = 0; i < 17; ++i) {
      top->fence_sel = i;
      top->eval();
      eq("fence.dpb_base", top->fence_dpb_base, 0);
    }
    uint32_t chroma_rows = sampling == HV_CHROMA_MONO ? 0 : sampling == HV_CHROMA_420 ? (crop_h + 1) / 2 : crop_h;
    eq("fence.out_valid", top->fence_out_valid, 1);
    eq("fence.out_luma_base", top->fence_out_luma_base, out_luma);
    eq("fence.out_luma_end", top->fence_out_luma_end, (out_luma + uint64_t(pitch) * crop_h) & ADDR_MASK);
    eq("fence.out_chroma_base", top->fence_out_chroma_base, out_chroma);
    eq("fence.out_chroma_end", top->fence_out_chroma_end, (out_chroma + uint64_t(pitch) * chroma_rows) & ADDR_MASK);
  }

  void check_table(const Pic& p) {
    if (is_jpeg(p.desc)) {
      TB_CHECK(tbl_words.size() == QUANT_WORDS + HUFF_WORDS, "stream %d seq %u: %zu table words before start",
               p.stream, p.seq, tbl_words.size());
      for (size_t i = 0; i < tbl_words.size() && i < QUANT_WORDS + HUFF_WORDS; ++i) {
        bool quant = i < QUANT_WORDS;
        uint32_t id = quant ? TBL_ID_QUANT : TBL_ID_HUFF;
        uint32_t addr = quant ? i : i - QUANT_WORDS;
        uint32_t want = quant ? mem.rd32(p.quant + 4 * addr) : mem.rd32(p.huff + 4 * addr);
        if (tbl_words[i][0] != id || tbl_words[i][1] != addr || tbl_words[i][2] != want) {
          fail("stream %d seq %u: table word %zu id %u addr %u data %08x, expected id %u addr %u data %08x",
               p.stream, p.seq, i, tbl_words[i][0], tbl_words[i][1], tbl_words[i][2], id, addr, want);
          break;
        }
      }
      return;
    }
    if (is_mpeg2(p.desc)) {
      TB_CHECK(tbl_words.size() == M2_QUANT_WORDS, "stream %d seq %u: %zu table words before start", p.stream,
               p.seq, tbl_words.size());
      for (size_t i = 0; i < tbl_words.size() && i < M2_QUANT_WORDS; ++i) {
        uint32_t want = mem.rd32(p.quant + 4 * i);
        if (tbl_words[i][0] != TBL_ID_QUANT || tbl_words[i][1] != i || tbl_words[i][2] != want) {
          fail("stream %d seq %u: table word %zu id %u addr %u data %08x, expected id %u addr %zu data %08x",
               p.stream, p.seq, i, tbl_words[i][0], tbl_words[i][1], tbl_words[i][2], TBL_ID_QUANT, i, want);
          break;
        }
      }
      return;
    }
    TB_CHECK(tbl_words.size() == 56, "stream %d seq %u: %zu table words before start", p.stream, p.seq,
             tbl_words.size());
    for (size_t i = 0; i < tbl_words.size() && i < 56; ++i) {
      uint32_t want = p.scaling ? mem.rd32(p.scaling + 4 * i) : 0x10101010u;
      TB_CHECK(tbl_words[i][0] == 0 && tbl_words[i][1] == i && tbl_words[i][2] == want,
               "table word %zu: id %u addr %u data %08x, expected addr %zu data %08x", i, tbl_words[i][0],
               tbl_words[i][1], tbl_words[i][2], i, want);
    }
  }

  // entries that the block reads, only the first of a jpeg or mpeg-2 list
  size_t read_entries(const Pic& p) const { return whole_picture_entry(p.desc) ? 1 : p.entries.size(); }

  // expected entry error of slice entry i of a started picture
  bool entry_error(const Pic& p, size_t i) const {
    const auto& e = p.entries[i];
    uint64_t data = addr40(e[HV_E_DATA_LO], e[HV_E_DATA_HI]);
    uint64_t end = addr40(e[HV_E_END_LO], e[HV_E_END_HI]);
    uint64_t bs = addr40(p.desc[HV_D_BS_ADDR_LO], p.desc[HV_D_BS_ADDR_HI]);
    uint64_t bs_end = bs + p.desc[HV_D_BS_LEN];
    bool read_err = i >= 4 && mem.hits_error(p.list_addr + 32 * i, 32);
    bool type_err = !whole_picture_entry(p.desc) && HV_E_SLICE_TYPE(e[HV_E_SLICE]) == 3;
    return read_err || type_err || data < bs || end > bs_end || end <= data || table_error(p, i);
  }

  // a P or B slice whose entry is usable loads its reference table
  bool loads_table(const Pic& p, size_t i) const {
    const auto& e = p.entries[i];
    uint64_t data = addr40(e[HV_E_DATA_LO], e[HV_E_DATA_HI]);
    uint64_t end = addr40(e[HV_E_END_LO], e[HV_E_END_HI]);
    uint64_t bs = addr40(p.desc[HV_D_BS_ADDR_LO], p.desc[HV_D_BS_ADDR_HI]);
    uint64_t bs_end = bs + p.desc[HV_D_BS_LEN];
    uint32_t type = HV_E_SLICE_TYPE(e[HV_E_SLICE]);
    bool read_err = i >= 4 && mem.hits_error(p.list_addr + 32 * i, 32);
    if (whole_picture_entry(p.desc)) return false;
    return (type == HV_SLICE_P || type == HV_SLICE_B) && !read_err && data >= bs && end <= bs_end && end > data;
  }

  // the weights are read only for a slice that uses explicit weighted prediction
  bool explicit_weights(const Pic& p, size_t i) const {
    uint32_t ctrl = p.desc[HV_D_CTRL];
    if (HV_E_SLICE_TYPE(p.entries[i][HV_E_SLICE]) == HV_SLICE_P) return (ctrl & HV_D_CTRL_WEIGHTED_PRED) != 0;
    return ((ctrl >> 11) & 3) == 1;
  }

  std::vector<uint32_t> table_words(const Pic& p, size_t i) const {
    std::vector<uint32_t> words;
    bool weights = explicit_weights(p, i);
    for (uint32_t k = 0; k < REF_WORDS; ++k) {
      if (weights || k < 128 || k >= 384) words.push_back(k);
    }
    return words;
  }

  bool table_error(const Pic& p, size_t i) const {
    const auto& e = p.entries[i];
    uint64_t table = addr40(e[HV_E_REF_TABLE_LO], e[HV_E_REF_TABLE_HI]) & ~15ull;
    if (!loads_table(p, i)) return false;
    if (explicit_weights(p, i)) return mem.hits_error(table, 4 * REF_WORDS);
    return mem.hits_error(table, 512) || mem.hits_error(table + 1536, 128);
  }

  void take_slice() {
    Pic* p = pipe.pic;
    if (!pipe.running || !p) {
      fail("slice offered without a picture in flight");
      return;
    }
    size_t i = pipe.slices_taken++;
    if (i >= read_entries(*p)) {
      fail("stream %d seq %u: slice %zu beyond the %zu entries read", p->stream, p->seq, i, read_entries(*p));
      return;
    }
    const auto& e = p->entries[i];
    int slot = top->slice_slot;
    TB_CHECK(!pipe.slot_busy[slot], "slice %zu loaded into busy slot %d", i, slot);
    pipe.slot_busy[slot] = true;
    bool last = (i + 1 == read_entries(*p));
    auto eq = [&](const char* name, uint64_t got, uint64_t want) {
      TB_CHECK(got == want, "stream %d seq %u slice %zu: %s %llx, expected %llx", p->stream, p->seq, i, name,
               (unsigned long long)got, (unsigned long long)want);
    };
    eq("slice_num", top->slice_num, i);
    eq("last", top->slice_last, last ? 1 : 0);
    eq("entry_error", top->slice_entry_error, entry_error(*p, i) ? 1 : 0);
    // a jpeg or mpeg-2 entry is an i slice from macroblock 0
    bool whole = whole_picture_entry(p->desc);
    uint32_t want_word = (e[HV_E_SLICE] & 0x7FFFFFFF);
    if (whole) want_word = (want_word & ~3u) | HV_SLICE_I;
    eq("first_mb", top->slice_first_mb, whole ? 0 : e[HV_E_FIRST_MB] & 0x1FFFF);
    eq("data_addr", top->slice_data_addr, addr40(e[HV_E_DATA_LO], e[HV_E_DATA_HI]));
    eq("data_bit", top->slice_data_bit, (e[HV_E_DATA_HI] >> 8) & 7);
    eq("end_addr", top->slice_end_addr, addr40(e[HV_E_END_LO], e[HV_E_END_HI]));
    eq("slice word", top->slice_word, want_word);
    eq("ref_table", top->slice_ref_table, addr40(e[HV_E_REF_TABLE_LO], e[HV_E_REF_TABLE_HI]));
    uint32_t type = HV_E_SLICE_TYPE(want_word);
    if (type == HV_SLICE_P || type == HV_SLICE_B) p->inter_slices = true;

    // the reference table reached the slot in word order before the slice
    auto& words = ref_words[slot];
    if (loads_table(*p, i)) {
      uint64_t table = addr40(e[HV_E_REF_TABLE_LO], e[HV_E_REF_TABLE_HI]) & ~15ull;
      std::vector<uint32_t> want_words = table_words(*p, i);
      TB_CHECK(words.size() == want_words.size(), "stream %d seq %u slice %zu: %zu table words in slot %d, expected %zu",
               p->stream, p->seq, i, words.size(), slot, want_words.size());
      for (size_t k = 0; k < words.size() && k < want_words.size(); ++k) {
        uint32_t addr = want_words[k];
        uint32_t want = mem.rd32(table + 4 * addr);
        if (words[k][0] != addr || words[k][1] != want) {
          fail("stream %d seq %u slice %zu: table word %zu addr %u data %08x, expected addr %u data %08x", p->stream,
               p->seq, i, k, words[k][0], words[k][1], addr, want);
          break;
        }
      }
      ++ref_tables_checked;
    } else {
      TB_CHECK(words.empty(), "stream %d seq %u slice %zu: %zu table words for a slice without a table",
               p->stream, p->seq, i, words.size());
    }
    words.clear();
    TB_CHECK(mvp_notice_valid[slot] && mvp_notice_word[slot] == want_word,
             "stream %d seq %u slice %zu: slice notice of slot %d missing or wrong", p->stream, p->seq, i, slot);
    mvp_notice_valid[slot] = false;
    if (last) pipe.last_taken = true;
    pipe.frees.push_back({g_cycle + rng.u(1, 60), slot, rng.p(0.5)});
  }

  // memory layout

  uint64_t alloc(uint64_t bytes, uint64_t align) {
    uint64_t a = (alloc_next + rng.u(0, 4) * align + align - 1) & ~(align - 1);
    alloc_next = a + bytes;
    return a & ADDR_MASK;
  }

  // a list placed so that it may straddle a 4 KB boundary
  uint64_t alloc_list(uint64_t bytes) {
    if (rng.p(0.3)) {
      uint64_t page = (alloc_next + 0x1FFF) & ~0xFFFull;
      uint64_t a = page + 4096 - 16 * rng.u(1, 6);
      alloc_next = a + bytes;
      return a;
    }
    return alloc(bytes, 16);
  }

  // reference validation from the interface specification
  int validate(const Pic& p, const StreamModel& sm) const {
    const auto& d = p.desc;
    if (mem.hits_error(p.desc_addr, 256)) return HV_CODE_AXI_ERROR;
    uint32_t ctrl = d[HV_D_CTRL];
    uint32_t std_code = ctrl & 3, structure = (ctrl >> 2) & 3, chroma = (ctrl >> 8) & 3;
    uint32_t w = d[HV_D_SIZE] & 0x1FF, h = (d[HV_D_SIZE] >> 16) & 0x1FF;
    uint32_t n_dpb = (sm.cfg >> 4) & 0x1F;
    bool bad = false;
    bad |= std_code != HV_S_CFG_STD(sm.cfg);
    bad |= w < 3 || w > sm.width || h < 3 || h > sm.height;
    bad |= std_code != HV_STD_JPEG && ((ctrl >> 16) & 0x1F) >= n_dpb;
    bad |= ((ctrl >> 14) & 1) && ((ctrl >> 21) & 0x1F) >= n_dpb;
    bad |= structure != HV_STRUCT_FRAME && !(sm.cfg & HV_S_CFG_INTERLACED);
    bool field = structure == HV_STRUCT_TOP || structure == HV_STRUCT_BOTTOM;
    bad |= (field || structure == HV_STRUCT_MBAFF) && (h & 1);
    bool mpeg2 = std_code == HV_STD_MPEG2;
    bad |= mpeg2 && structure == HV_STRUCT_MBAFF;
    uint64_t mbs = field ? uint64_t(w) * (h / 2) : uint64_t(w) * h;
    bool jpeg = std_code == HV_STD_JPEG;
    if (jpeg) {
      Grid g = jpeg_grid(d);
      mbs = uint64_t(g.cols) * g.rows;
    }
    uint32_t count = d[HV_D_SLICE_COUNT] & 0x1FFFF;
    bad |= count == 0 || count > mbs || (jpeg && count != 1);
    uint64_t per_mb = jpeg ? HV_MAX_BYTES_PER_MCU_JPEG : mpeg2 ? HV_MAX_BYTES_PER_MB_MPEG : HV_MAX_BYTES_PER_MB_H264;
    bad |= d[HV_D_BS_LEN] > mbs * per_mb + HV_MAX_BYTES_SLACK;
    uint32_t cx = d[HV_D_CROP_XY] & 0x1FFF, cy = (d[HV_D_CROP_XY] >> 16) & 0x1FFF;
    uint32_t cw = d[HV_D_CROP_WH] & 0x1FFF, ch = (d[HV_D_CROP_WH] >> 16) & 0x1FFF;
    bad |= cx + cw > 16 * w || cy + ch > 16 * h || (cx & 1) || (cy & 1) || cw == 0 || ch == 0;
    bool raster = (sm.cfg & HV_S_CFG_OUT_NV12) || std_code == HV_STD_JPEG;
    if (raster) {
      uint32_t pitch = d[HV_D_OUT_PITCH] & 0xFFFF;
      uint32_t row = (std_code == HV_STD_JPEG && ((d[HV_D_STD0] >> 2) & 3) == 3) ? 2 * cw : cw;
      bad |= pitch < row || (pitch & 15) || (d[HV_D_OUT_LUMA_LO] & 15) || (d[HV_D_OUT_CHROMA_LO] & 15);
    }
    if (jpeg) {
      bad |= addr40(d[HV_D_QUANT_LO], d[HV_D_QUANT_HI]) == 0 || addr40(d[HV_D_HUFF_LO], d[HV_D_HUFF_HI]) == 0;
      bad |= cx != 0 || cy != 0;
      uint32_t components = (d[HV_D_STD0] & 3) + 1;
      bad |= components != (jpeg_sampling(d) == HV_CHROMA_MONO ? 1u : 3u);
    }
    bad |= ((d[HV_D_COLOC] >> 7) & 1) && (d[HV_D_COLOC] & 0x1F) >= n_dpb;
    if (bad) return HV_CODE_DESC_ERROR;
    // picture_coding_type 4 (D picture) is not MPEG-2
    if (mpeg2 && (avc || (d[HV_D_STD0] & 3) == 3)) return HV_CODE_UNSUPPORTED;
    if (std_code == HV_STD_MPEG4) return HV_CODE_UNSUPPORTED;
    if (std_code == HV_STD_H264 && ((ctrl & HV_D_CTRL_TRANSFORM_BYPASS) || chroma > HV_CHROMA_420)) {
      return HV_CODE_UNSUPPORTED;
    }
    // a jpeg picture reads its 256-byte quantisation and 2048-byte huffman tables before the start
    if (jpeg && (mem.hits_error(p.quant, 256) || mem.hits_error(p.huff, 2048))) return HV_CODE_AXI_ERROR;
    // an mpeg-2 picture reads its 128-byte matrices and the first entry alone
    if (mpeg2 && mem.hits_error(p.quant, 128)) return HV_CODE_AXI_ERROR;
    if (mpeg2) count = 1;
    // the block reads 224 bytes of the scaling table and the first four entries before the start
    if (!jpeg && !mpeg2 && p.scaling && mem.hits_error(p.scaling, 224)) return HV_CODE_AXI_ERROR;
    if (mem.hits_error(p.list_addr, 32ull * std::min<uint32_t>(count, 4))) return HV_CODE_AXI_ERROR;
    return HV_CODE_OK;
  }

  struct PicOptions {
    int max_slices = 10;
    int min_slices = 1;
    double p_slice_type = 0.0;  // chance of a P, B or reserved slice type per entry
    double p_table_error = 0.0;  // chance of a read error in the reference table of a P or B entry
    double p_out_of_range = 0.0;
    double p_scaling = 0.5;
    double p_field = 0.4;  // chance of a top or bottom field picture in an interlaced stream
  };

  // a valid H.264 intra picture for stream s, not yet written to memory
  Pic make_pic(int s, const PicOptions& o) {
    StreamModel& sm = streams[s];
    Pic p;
    p.stream = s;
    uint32_t w = static_cast<uint32_t>(rng.u(3, sm.width));
    uint32_t h = static_cast<uint32_t>(rng.u(3, sm.height));
    uint32_t structure = HV_STRUCT_FRAME;
    if ((sm.cfg & HV_S_CFG_INTERLACED) && sm.height >= 4 && rng.p(o.p_field)) {
      structure = rng.p(0.5) ? HV_STRUCT_TOP : HV_STRUCT_BOTTOM;
      h = 2 * static_cast<uint32_t>(rng.u(2, sm.height / 2));
    }
    uint32_t n_dpb = std::max<uint32_t>(1, (sm.cfg >> 4) & 0x1F);
    uint32_t ctrl = HV_D_CTRL_STD(HV_STD_H264) | HV_D_CTRL_STRUCTURE(structure) |
                    HV_D_CTRL_CHROMA(rng.p(0.8) ? HV_CHROMA_420 : HV_CHROMA_MONO) |
                    HV_D_CTRL_TARGET_DPB(rng.u(0, n_dpb - 1));
    if (rng.p(0.5)) ctrl |= HV_D_CTRL_REFERENCE;
    if (rng.p(0.5)) ctrl |= HV_D_CTRL_TRANSFORM_8X8;
    if (rng.p(0.3)) ctrl |= HV_D_CTRL_CONSTRAINED_INTRA;
    if (rng.p(0.2)) ctrl |= HV_D_CTRL_WEIGHTED_PRED | HV_D_CTRL_WEIGHTED_BIPRED(rng.u(0, 3));
    if (rng.p(0.2)) ctrl |= HV_D_CTRL_DIRECT_8X8_INFERENCE;
    if (rng.p(0.4)) ctrl |= HV_D_CTRL_CONCEAL_REF_VALID | HV_D_CTRL_CONCEAL_REF_DPB(rng.u(0, n_dpb - 1));
    auto& d = p.desc;
    d.fill(0);
    d[HV_D_CTRL] = ctrl;
    if (rng.p(0.3)) d[HV_D_COLOC] = 0x80u | static_cast<uint32_t>(rng.u(0, n_dpb - 1)) | (rng.p(0.5) ? 0x20u : 0);
    d[HV_D_SIZE] = w | (h << 16);
    uint32_t cx = 2 * static_cast<uint32_t>(rng.u(0, 3)), cy = 2 * static_cast<uint32_t>(rng.u(0, 3));
    uint32_t cw = static_cast<uint32_t>(rng.u(std::max<uint32_t>(1, 16 * w - cx - 16), 16 * w - cx));
    uint32_t ch = static_cast<uint32_t>(rng.u(std::max<uint32_t>(1, 16 * h - cy - 16), 16 * h - cy));
    d[HV_D_CROP_XY] = cx | (cy << 16);
    d[HV_D_CROP_WH] = cw | (ch << 16);
    d[HV_D_QP_OFFSET] = static_cast<uint32_t>(rng.u(0, 31) | (rng.u(0, 31) << 8));
    d[HV_D_POC] = static_cast<uint32_t>(rng.u(0, 0xFFFFFFFF));
    uint64_t mbs = structure == HV_STRUCT_FRAME ? uint64_t(w) * h : uint64_t(w) * (h / 2);
    uint32_t bs_len = static_cast<uint32_t>(rng.u(64, mbs * 512 + 1024));
    uint64_t bs = alloc(bs_len, 1);
    d[HV_D_BS_ADDR_LO] = static_cast<uint32_t>(bs);
    d[HV_D_BS_ADDR_HI] = static_cast<uint32_t>(bs >> 32);
    d[HV_D_BS_LEN] = bs_len;
    uint64_t most = std::min<uint64_t>(mbs, o.max_slices);
    uint32_t count = static_cast<uint32_t>(rng.u(std::min<uint64_t>(o.min_slices, most), most));
    p.list_addr = alloc_list(32ull * count);
    d[HV_D_SLICE_LIST_LO] = static_cast<uint32_t>(p.list_addr);
    d[HV_D_SLICE_LIST_HI] = static_cast<uint32_t>(p.list_addr >> 32);
    d[HV_D_SLICE_COUNT] = count;
    if (rng.p(o.p_scaling)) {
      p.scaling = alloc_list(256);
      d[HV_D_SCALING_LO] = static_cast<uint32_t>(p.scaling);
      d[HV_D_SCALING_HI] = static_cast<uint32_t>(p.scaling >> 32);
      for (int i = 0; i < 256; ++i) mem.wr8(p.scaling + i, static_cast<uint8_t>(rng.u(1, 255)));
    }
    uint64_t luma = alloc(65536, 16), chroma = alloc(65536, 16);
    d[HV_D_OUT_LUMA_LO] = static_cast<uint32_t>(luma);
    d[HV_D_OUT_LUMA_HI] = static_cast<uint32_t>(luma >> 32);
    d[HV_D_OUT_CHROMA_LO] = static_cast<uint32_t>(chroma);
    d[HV_D_OUT_CHROMA_HI] = static_cast<uint32_t>(chroma >> 32);
    d[HV_D_OUT_PITCH] = ((cw + 15) & ~15u) + 16 * static_cast<uint32_t>(rng.u(0, 2));

    // slice entries inside the bitstream range
    uint32_t first_mb = 0;
    for (uint32_t i = 0; i < count; ++i) {
      std::array<uint32_t, 8> e{};
      uint64_t span = std::max<uint64_t>(2, bs_len / count);
      uint64_t data = bs + i * span + rng.u(0, span / 2 - 1);
      uint64_t end = std::min<uint64_t>(bs + bs_len, data + 1 + rng.u(0, span / 2));
      // the edges of the bitstream range, inside and just outside
      if (i == 0 && rng.p(0.3)) data = bs;
      if (i + 1 == count && rng.p(0.3)) end = bs + bs_len;
      if (rng.p(o.p_out_of_range)) {
        switch (rng.u(0, 2)) {
          case 0: data = bs - rng.u(1, 2); break;
          case 1: end = bs + bs_len + rng.u(1, 2); break;
          default: end = data - rng.u(0, 1); break;
        }
      }
      e[HV_E_DATA_LO] = static_cast<uint32_t>(data);
      e[HV_E_DATA_HI] = HV_E_DATA_HI_VALUE(data >> 32, rng.u(0, 7));
      e[HV_E_END_LO] = static_cast<uint32_t>(end);
      e[HV_E_END_HI] = static_cast<uint32_t>(end >> 32) & 0xFF;
      e[HV_E_FIRST_MB] = first_mb;
      first_mb += static_cast<uint32_t>(rng.u(1, 3));
      uint32_t type = HV_SLICE_I;
      if (rng.p(o.p_slice_type)) type = static_cast<uint32_t>(rng.u(0, 3) == 2 ? 3 : rng.u(0, 1));
      uint32_t word = static_cast<uint32_t>(rng.u(0, 0x7FFFFFFF)) & ~3u;
      e[HV_E_SLICE] = word | type;
      uint64_t ref = rng.u(0, ADDR_MASK) & ~15ull;
      if (type == HV_SLICE_P || type == HV_SLICE_B) {
        // some tables straddle a 4 KB boundary, and a few carry a read error
        ref = rng.p(0.3) ? alloc_list(2048) : alloc(2048, 16);
        for (int k = 0; k < 512; ++k) mem.wr32(ref + 4 * k, static_cast<uint32_t>(rng.u(0, 0xFFFFFFFF)));
        if (rng.p(o.p_table_error)) {
          uint64_t bad = ref + 16 * rng.u(0, REF_WORDS / 4 - 1);
          mem.error_ranges.push_back({bad, bad + 16});
        }
        ref |= rng.u(0, 15);
      }
      e[HV_E_REF_TABLE_LO] = static_cast<uint32_t>(ref);
      e[HV_E_REF_TABLE_HI] = static_cast<uint32_t>(ref >> 32);
      p.entries.push_back(e);
    }
    return p;
  }

  struct JpegOptions {
    int sampling = -1;  // or any
    uint32_t width = 0, height = 0;  // image size, or random within the stream
  };

  // a valid jpeg picture for stream s, with noise in the fields that jpeg ignores
  Pic make_jpeg_pic(int s, const JpegOptions& o) {
    StreamModel& sm = streams[s];
    Pic p;
    p.stream = s;
    uint32_t sampling = o.sampling >= 0 ? static_cast<uint32_t>(o.sampling) : static_cast<uint32_t>(rng.u(0, 3));
    uint32_t cw = o.width ? o.width : static_cast<uint32_t>(rng.u(33, 16 * sm.width));
    uint32_t ch = o.height ? o.height : static_cast<uint32_t>(rng.u(33, 16 * sm.height));
    uint32_t w = (cw + 15) / 16, h = (ch + 15) / 16;
    uint32_t ctrl = HV_D_CTRL_STD(HV_STD_JPEG) | HV_D_CTRL_CHROMA(rng.u(0, 3)) | HV_D_CTRL_TARGET_DPB(rng.u(0, 31));
    if (rng.p(0.5)) ctrl |= HV_D_CTRL_REFERENCE | HV_D_CTRL_CABAC | HV_D_CTRL_TRANSFORM_8X8;
    if (rng.p(0.5)) ctrl |= HV_D_CTRL_CONSTRAINED_INTRA | HV_D_CTRL_WEIGHTED_PRED | HV_D_CTRL_WEIGHTED_BIPRED(rng.u(0, 3));
    if (rng.p(0.5)) ctrl |= HV_D_CTRL_DIRECT_8X8_INFERENCE | HV_D_CTRL_TRANSFORM_BYPASS;
    uint32_t n_dpb = (sm.cfg >> 4) & 0x1F;
    if (n_dpb > 0 && rng.p(0.5)) ctrl |= HV_D_CTRL_CONCEAL_REF_VALID | HV_D_CTRL_CONCEAL_REF_DPB(rng.u(0, n_dpb - 1));
    auto& d = p.desc;
    d.fill(0);
    d[HV_D_CTRL] = ctrl;
    if (n_dpb > 0 && rng.p(0.5)) d[HV_D_COLOC] = 0x80u | static_cast<uint32_t>(rng.u(0, n_dpb - 1));
    d[HV_D_SIZE] = w | (h << 16);
    d[HV_D_CROP_WH] = cw | (ch << 16);
    d[HV_D_QP_OFFSET] = static_cast<uint32_t>(rng.u(0, 31) | (rng.u(0, 31) << 8));
    d[HV_D_POC] = static_cast<uint32_t>(rng.u(0, 0xFFFFFFFF));
    d[HV_D_FIELD_POC] = static_cast<uint32_t>(rng.u(0, 0xFFFFFFFF));
    d[HV_D_STD0] = (sampling << 2) | (sampling == HV_CHROMA_MONO ? 0u : 2u);
    d[HV_D_STD1] = static_cast<uint32_t>(rng.u(0, 0xFFFFFFFF));
    d[HV_D_STD2] = static_cast<uint32_t>(rng.u(0, 0xFFFFFFFF));
    Grid g = jpeg_grid(d);
    uint64_t mcus = uint64_t(g.cols) * g.rows;
    uint32_t bs_len = static_cast<uint32_t>(rng.u(64, std::min<uint64_t>(mcus * 2048 + 1024, 1u << 22)));
    uint64_t bs = alloc(bs_len, 1);
    d[HV_D_BS_ADDR_LO] = static_cast<uint32_t>(bs);
    d[HV_D_BS_ADDR_HI] = static_cast<uint32_t>(bs >> 32);
    d[HV_D_BS_LEN] = bs_len;
    p.list_addr = alloc_list(32);
    d[HV_D_SLICE_LIST_LO] = static_cast<uint32_t>(p.list_addr);
    d[HV_D_SLICE_LIST_HI] = static_cast<uint32_t>(p.list_addr >> 32);
    d[HV_D_SLICE_COUNT] = 1;
    if (rng.p(0.5)) {
      uint64_t scaling = rng.u(1, ADDR_MASK);
      d[HV_D_SCALING_LO] = static_cast<uint32_t>(scaling);
      d[HV_D_SCALING_HI] = static_cast<uint32_t>(scaling >> 32);
    }

    // tables with random contents, some across a 4 KB boundary
    uint64_t quant = alloc_list(256), huff = alloc_list(2048);
    for (int i = 0; i < 256; ++i) mem.wr8(quant + i, static_cast<uint8_t>(rng.u(0, 255)));
    for (int i = 0; i < 2048; ++i) mem.wr8(huff + i, static_cast<uint8_t>(rng.u(0, 255)));
    d[HV_D_QUANT_LO] = static_cast<uint32_t>(quant);
    d[HV_D_QUANT_HI] = static_cast<uint32_t>(quant >> 32);
    d[HV_D_HUFF_LO] = static_cast<uint32_t>(huff);
    d[HV_D_HUFF_HI] = static_cast<uint32_t>(huff >> 32);

    // output rows, 4:4:4 chroma rows twice the width
    uint32_t row = sampling == HV_CHROMA_444 ? 2 * cw : cw;
    uint64_t luma = alloc(65536, 16), chroma = alloc(65536, 16);
    d[HV_D_OUT_LUMA_LO] = static_cast<uint32_t>(luma);
    d[HV_D_OUT_LUMA_HI] = static_cast<uint32_t>(luma >> 32);
    d[HV_D_OUT_CHROMA_LO] = static_cast<uint32_t>(chroma);
    d[HV_D_OUT_CHROMA_HI] = static_cast<uint32_t>(chroma >> 32);
    d[HV_D_OUT_PITCH] = ((row + 15) & ~15u) + 16 * static_cast<uint32_t>(rng.u(0, 2));

    // one entry over the data, with a random type and first macroblock that jpeg ignores
    std::array<uint32_t, 8> e{};
    uint64_t data = rng.p(0.5) ? bs : bs + rng.u(0, bs_len / 2);
    uint64_t end = rng.p(0.5) ? bs + bs_len : data + 1 + rng.u(0, bs + bs_len - data - 1);
    e[HV_E_DATA_LO] = static_cast<uint32_t>(data);
    e[HV_E_DATA_HI] = HV_E_DATA_HI_VALUE(data >> 32, rng.u(0, 7));
    e[HV_E_END_LO] = static_cast<uint32_t>(end);
    e[HV_E_END_HI] = static_cast<uint32_t>(end >> 32) & 0xFF;
    e[HV_E_FIRST_MB] = static_cast<uint32_t>(rng.u(0, 0x1FFFF));
    e[HV_E_SLICE] = static_cast<uint32_t>(rng.u(0, 0x7FFFFFFF));
    uint64_t ref = rng.u(0, ADDR_MASK);
    e[HV_E_REF_TABLE_LO] = static_cast<uint32_t>(ref);
    e[HV_E_REF_TABLE_HI] = static_cast<uint32_t>(ref >> 32);
    p.entries.push_back(e);
    return p;
  }

  struct Mpeg2Options {
    double p_field = 0.5;  // chance of a top or bottom field picture in an interlaced stream
    int max_entries = 1;  // entries in the list, of which only the first is read
  };

  // a valid mpeg-2 picture for stream s, with noise in the fields that mpeg-2 ignores
  Pic make_mpeg2_pic(int s, const Mpeg2Options& o) {
    StreamModel& sm = streams[s];
    Pic p;
    p.stream = s;
    uint32_t w = static_cast<uint32_t>(rng.u(3, sm.width));
    uint32_t h = static_cast<uint32_t>(rng.u(3, sm.height));
    uint32_t structure = HV_STRUCT_FRAME;
    if ((sm.cfg & HV_S_CFG_INTERLACED) && sm.height >= 4 && rng.p(o.p_field)) {
      structure = rng.p(0.5) ? HV_STRUCT_TOP : HV_STRUCT_BOTTOM;
      h = 2 * static_cast<uint32_t>(rng.u(2, sm.height / 2));
    }
    uint32_t n_dpb = std::max<uint32_t>(1, (sm.cfg >> 4) & 0x1F);
    uint32_t ctrl = HV_D_CTRL_STD(HV_STD_MPEG2) | HV_D_CTRL_STRUCTURE(structure) | HV_D_CTRL_CHROMA(rng.u(0, 3)) |
                    HV_D_CTRL_TARGET_DPB(rng.u(0, n_dpb - 1));
    if (rng.p(0.5)) ctrl |= HV_D_CTRL_REFERENCE;
    if (rng.p(0.4)) ctrl |= HV_D_CTRL_CONCEAL_REF_VALID | HV_D_CTRL_CONCEAL_REF_DPB(rng.u(0, n_dpb - 1));
    if (rng.p(0.3)) ctrl |= HV_D_CTRL_CABAC | HV_D_CTRL_TRANSFORM_8X8 | HV_D_CTRL_CONSTRAINED_INTRA;
    if (rng.p(0.3)) ctrl |= HV_D_CTRL_WEIGHTED_PRED | HV_D_CTRL_WEIGHTED_BIPRED(rng.u(0, 3));
    if (rng.p(0.3)) ctrl |= HV_D_CTRL_DIRECT_8X8_INFERENCE | HV_D_CTRL_TRANSFORM_BYPASS;
    auto& d = p.desc;
    d.fill(0);
    d[HV_D_CTRL] = ctrl;
    if (rng.p(0.3)) d[HV_D_COLOC] = 0x80u | static_cast<uint32_t>(rng.u(0, n_dpb - 1)) | (rng.p(0.5) ? 0x20u : 0);
    d[HV_D_SIZE] = w | (h << 16);
    uint32_t cx = 2 * static_cast<uint32_t>(rng.u(0, 3)), cy = 2 * static_cast<uint32_t>(rng.u(0, 3));
    uint32_t cw = static_cast<uint32_t>(rng.u(std::max<uint32_t>(1, 16 * w - cx - 16), 16 * w - cx));
    uint32_t ch = static_cast<uint32_t>(rng.u(std::max<uint32_t>(1, 16 * h - cy - 16), 16 * h - cy));
    d[HV_D_CROP_XY] = cx | (cy << 16);
    d[HV_D_CROP_WH] = cw | (ch << 16);
    d[HV_D_QP_OFFSET] = static_cast<uint32_t>(rng.u(0, 31) | (rng.u(0, 31) << 8));
    d[HV_D_POC] = static_cast<uint32_t>(rng.u(0, 0xFFFFFFFF));
    d[HV_D_FIELD_POC] = static_cast<uint32_t>(rng.u(0, 0xFFFFFFFF));

    // picture coding extension with every flag and f_code at random, references at any index
    d[HV_D_STD0] = static_cast<uint32_t>(rng.u(0, 2)) | (static_cast<uint32_t>(rng.u(0, 0x1FF)) << 2) |
                   (static_cast<uint32_t>(rng.u(0, 0xFFFF)) << 16);
    d[HV_D_REFS] = static_cast<uint32_t>(rng.u(0, 31)) | (static_cast<uint32_t>(rng.u(0, 31)) << 8);

    uint64_t mbs = structure == HV_STRUCT_FRAME ? uint64_t(w) * h : uint64_t(w) * (h / 2);
    uint32_t bs_len = static_cast<uint32_t>(rng.u(64, mbs * 512 + 1024));
    uint64_t bs = alloc(bs_len, 1);
    d[HV_D_BS_ADDR_LO] = static_cast<uint32_t>(bs);
    d[HV_D_BS_ADDR_HI] = static_cast<uint32_t>(bs >> 32);
    d[HV_D_BS_LEN] = bs_len;
    uint32_t count = static_cast<uint32_t>(rng.u(1, std::min<uint64_t>(mbs, o.max_entries)));
    p.list_addr = alloc_list(32ull * count);
    d[HV_D_SLICE_LIST_LO] = static_cast<uint32_t>(p.list_addr);
    d[HV_D_SLICE_LIST_HI] = static_cast<uint32_t>(p.list_addr >> 32);
    d[HV_D_SLICE_COUNT] = count;

    // matrices, some across a 4 KB boundary, and addresses of tables that mpeg-2 does not read
    uint64_t quant = alloc_list(128);
    for (int i = 0; i < 128; ++i) mem.wr8(quant + i, static_cast<uint8_t>(rng.u(1, 255)));
    d[HV_D_QUANT_LO] = static_cast<uint32_t>(quant);
    d[HV_D_QUANT_HI] = static_cast<uint32_t>(quant >> 32);
    if (rng.p(0.5)) {
      uint64_t scaling = alloc(256, 16), huff = alloc(2048, 16);
      d[HV_D_SCALING_LO] = static_cast<uint32_t>(scaling);
      d[HV_D_SCALING_HI] = static_cast<uint32_t>(scaling >> 32);
      d[HV_D_HUFF_LO] = static_cast<uint32_t>(huff);
      d[HV_D_HUFF_HI] = static_cast<uint32_t>(huff >> 32);
      mem.error_ranges.push_back({scaling, scaling + 256});
      mem.error_ranges.push_back({huff, huff + 2048});
    }

    uint64_t luma = alloc(65536, 16), chroma = alloc(65536, 16);
    d[HV_D_OUT_LUMA_LO] = static_cast<uint32_t>(luma);
    d[HV_D_OUT_LUMA_HI] = static_cast<uint32_t>(luma >> 32);
    d[HV_D_OUT_CHROMA_LO] = static_cast<uint32_t>(chroma);
    d[HV_D_OUT_CHROMA_HI] = static_cast<uint32_t>(chroma >> 32);
    d[HV_D_OUT_PITCH] = ((cw + 15) & ~15u) + 16 * static_cast<uint32_t>(rng.u(0, 2));

    // the first entry covers the data with the initial quantiser_scale_code, the others are never read
    for (uint32_t i = 0; i < count; ++i) {
      std::array<uint32_t, 8> e{};
      uint64_t data = rng.p(0.5) ? bs : bs + rng.u(0, bs_len / 2);
      uint64_t end = rng.p(0.5) ? bs + bs_len : data + 1 + rng.u(0, bs + bs_len - data - 1);
      e[HV_E_DATA_LO] = static_cast<uint32_t>(data);
      e[HV_E_DATA_HI] = HV_E_DATA_HI_VALUE(data >> 32, rng.u(0, 7));
      e[HV_E_END_LO] = static_cast<uint32_t>(end);
      e[HV_E_END_HI] = static_cast<uint32_t>(end >> 32) & 0xFF;
      e[HV_E_SLICE] = HV_E_SLICE_QP(rng.u(1, 31));
      if (rng.p(0.3)) {
        e[HV_E_FIRST_MB] = static_cast<uint32_t>(rng.u(0, 0x1FFFF));
        e[HV_E_SLICE] |= static_cast<uint32_t>(rng.u(0, 0x7FFFFFFF)) & ~0xFCu;
        uint64_t ref = rng.u(0, ADDR_MASK);
        e[HV_E_REF_TABLE_LO] = static_cast<uint32_t>(ref);
        e[HV_E_REF_TABLE_HI] = static_cast<uint32_t>(ref >> 32);
      }
      p.entries.push_back(e);
    }
    if (count > 1) mem.error_ranges.push_back({p.list_addr + 32, p.list_addr + 32ull * count});
    return p;
  }

  // writes the picture into the next ring entry and returns its sequence number
  uint32_t submit(int s, Pic p, bool ring_doorbell = true) {
    StreamModel& sm = streams[s];
    p.stream = s;
    p.seq = static_cast<uint32_t>(sm.pics.size());
    p.ring_idx = static_cast<int>(sm.tail);
    p.desc_addr = sm.ring_base + 256ull * sm.tail;
    for (int i = 0; i < 64; ++i) mem.wr32(p.desc_addr + 4 * i, p.desc[i]);
    for (size_t i = 0; i < p.entries.size(); ++i) {
      for (int w = 0; w < 8; ++w) mem.wr32(p.list_addr + 32 * i + 4 * w, p.entries[i][w]);
    }
    uint32_t w = p.desc[HV_D_SIZE] & 0x1FF, h = (p.desc[HV_D_SIZE] >> 16) & 0x1FF;
    uint32_t structure = (p.desc[HV_D_CTRL] >> 2) & 3;
    p.pic_mbs = (structure == HV_STRUCT_TOP || structure == HV_STRUCT_BOTTOM) ? w * (h / 2) : w * h;
    if (is_jpeg(p.desc)) {
      Grid g = jpeg_grid(p.desc);
      p.pic_mbs = g.cols * g.rows;
      p.quant = addr40(p.desc[HV_D_QUANT_LO], p.desc[HV_D_QUANT_HI]) & ~15ull;
      p.huff = addr40(p.desc[HV_D_HUFF_LO], p.desc[HV_D_HUFF_HI]) & ~15ull;
    }
    if (is_mpeg2(p.desc)) p.quant = addr40(p.desc[HV_D_QUANT_LO], p.desc[HV_D_QUANT_HI]) & ~15ull;
    p.static_code = validate(p, sm);
    if (is_mpeg2(p.desc)) {
      // a p picture names its forward reference, a b picture both. such a picture completes OK
      // here, because only a reference read of the index in hv_mcf raises FENCE_ERROR
      uint32_t coded = p.desc[HV_D_STD0] & 3, n_dpb = (sm.cfg >> 4) & 0x1F;
      bool forward = (p.desc[HV_D_REFS] & 0x1F) >= n_dpb, backward = ((p.desc[HV_D_REFS] >> 8) & 0x1F) >= n_dpb;
      p.ref_fence = (coded == 1 && forward) || (coded == 2 && (forward || backward));
    }
    sm.pics.push_back(p);
    sm.tail = (sm.tail + 1) % sm.ring_size;
    if (ring_doorbell) doorbell(s);
    return p.seq;
  }

  void doorbell(int s) { wr(HV_STREAM_REG(s, HV_S_TAIL), streams[s].tail); }

  // free ring entries from the view of software, which frees them on reading records
  uint32_t ring_room(int s) const {
    const StreamModel& sm = streams[s];
    uint32_t pending = static_cast<uint32_t>(sm.pics.size()) - sm.records_read;
    return sm.ring_size - 1 - pending;
  }

  struct StreamSetup {
    uint32_t std_code = HV_STD_H264;
    bool nv12 = false;
    bool interlaced = false;
    uint32_t n_dpb = 4;
    uint32_t width = 8, height = 6;
    uint32_t ring_size = 8;
  };

  // configuration of an idle stream, with the tail at zero
  void configure(int s, const StreamSetup& c) {
    StreamModel& sm = streams[s];
    sm.cfg = c.std_code | (c.nv12 ? HV_S_CFG_OUT_NV12 : 0) | (c.interlaced ? HV_S_CFG_INTERLACED : 0) |
             HV_S_CFG_N_DPB(c.n_dpb);
    sm.width = c.width;
    sm.height = c.height;
    sm.ring_size = c.ring_size;
    sm.ring_base = alloc(256ull * c.ring_size, 256);
    wr(HV_STREAM_REG(s, HV_S_CFG), sm.cfg);
    wr(HV_STREAM_REG(s, HV_S_SIZE), HV_S_SIZE_VALUE(c.width, c.height));
    wr(HV_STREAM_REG(s, HV_S_RING_LO), static_cast<uint32_t>(sm.ring_base));
    wr(HV_STREAM_REG(s, HV_S_RING_HI), static_cast<uint32_t>(sm.ring_base >> 32));
    wr(HV_STREAM_REG(s, HV_S_RING_SIZE), c.ring_size);
    for (uint32_t i = 0; i < 17; ++i) {
      sm.dpb[i] = rng.u(0, ADDR_MASK) & ~0xFFull;
      wr(HV_DPB_LO(s, i), static_cast<uint32_t>(sm.dpb[i]));
      wr(HV_DPB_HI(s, i), static_cast<uint32_t>(sm.dpb[i] >> 32));
    }
    sm.tail = 0;
    wr(HV_STREAM_REG(s, HV_S_TAIL), 0);
  }

  void open(int s) {
    StreamModel& sm = streams[s];
    wr(HV_STREAM_REG(s, HV_S_CTRL), HV_S_CTRL_OPEN);
    sm.open = true;
    sm.pics.clear();
    sm.next_cpl = 0;
    sm.pushes = 0;
    sm.records_read = 0;
    uint32_t st = rd(HV_STREAM_REG(s, HV_S_STATUS));
    TB_CHECK((st & 0xF0F) == HV_S_STATUS_OPEN, "stream %d status %08x after open", s, st);
    TB_CHECK(rd(HV_STREAM_REG(s, HV_S_HEAD)) == 0, "stream %d head not zero after open", s);
    TB_CHECK(sm.tail == 0, "stream %d opened with a tail other than zero", s);
  }

  void setup_open(int s, const StreamSetup& c) {
    configure(s, c);
    open(s);
  }

  // reads and pops every record of stream s and checks it against the model
  int service(int s) {
    StreamModel& sm = streams[s];
    uint32_t st = rd(HV_STREAM_REG(s, HV_S_STATUS));
    uint32_t n = HV_S_STATUS_CPL_COUNT(st);
    TB_CHECK(n <= 8, "stream %d completion count %u", s, n);
    for (uint32_t k = 0; k < n; ++k) {
      uint32_t seq = rd(HV_STREAM_REG(s, HV_S_CPL_SEQ));
      uint32_t mbs = rd(HV_STREAM_REG(s, HV_S_CPL_MBS));
      uint32_t status = rd(HV_STREAM_REG(s, HV_S_CPL_STATUS));
      wr(HV_STREAM_REG(s, HV_S_CPL_POP), 0);
      ++sm.records_read;
      TB_CHECK(status & HV_CPL_VALID, "stream %d record without VALID", s);
      if (sm.next_cpl >= sm.pics.size()) {
        fail("stream %d record %u beyond submitted pictures", s, seq);
        continue;
      }
      Pic& p = sm.pics[sm.next_cpl];
      TB_CHECK(p.completed, "stream %d record of sequence %u read before its completion", s, p.seq);
      Expected e = expected(p);
      int code = static_cast<int>(HV_CPL_CODE(status));
      TB_CHECK(seq == sm.next_cpl, "stream %d record sequence %u, expected %u", s, seq, sm.next_cpl);
      TB_CHECK(code == e.code || code == e.alt_code, "stream %d seq %u code %d, expected %d", s, seq, code,
               e.code);
      uint32_t want_mbs = (code == e.code) ? e.mbs : 0;
      uint32_t want_concealed = (code == e.code) ? e.concealed : 0;
      TB_CHECK(mbs == want_mbs, "stream %d seq %u macroblocks %u, expected %u", s, seq, mbs, want_mbs);
      TB_CHECK(HV_CPL_CONCEALED(status) == want_concealed, "stream %d seq %u concealed %u, expected %u", s, seq,
               HV_CPL_CONCEALED(status), want_concealed);
      ++sm.next_cpl;
    }
    return static_cast<int>(n);
  }

  bool all_done(int s) const {
    const StreamModel& sm = streams[s];
    return sm.next_cpl == sm.pics.size();
  }

  void service_until_done(const std::vector<int>& list, uint64_t limit) {
    uint64_t end = g_cycle + limit;
    for (;;) {
      bool done = true;
      for (int s : list) {
        service(s);
        done = done && all_done(s);
      }
      if (done) return;
      if (g_cycle > end) {
        for (int s : list) {
          if (!all_done(s)) {
            fail("stream %d: %u of %zu pictures completed in time", s, streams[s].next_cpl,
                 streams[s].pics.size());
          }
        }
        return;
      }
      run(rng.u(0, 40));
    }
  }

  void close_and_wait(int s) {
    wr(HV_STREAM_REG(s, HV_S_CTRL), HV_S_CTRL_CLOSE);
    for (int i = 0; i < 2000; ++i) {
      uint32_t st = rd(HV_STREAM_REG(s, HV_S_STATUS));
      service(s);
      if (st & HV_S_STATUS_IDLE) {
        streams[s].open = false;
        return;
      }
    }
    fail("stream %d never became idle", s);
  }

  void hw_reset(int cycles, bool apb_first) {
    in_reset = true;
    top->rst_n = 0;
    top->clk = 0;
    top->eval();
    port.reset();
    pipe.reset();
    pipe.hold = false;
    pipe.free_budget = -1;
    port.max_latency = 300;
    apb_state = APB_IDLE;
    for (auto& sm : streams) sm = StreamModel();
    inflight = nullptr;
    tbl_words.clear();
    for (auto& w : ref_words) w.clear();
    mvp_notice_valid.fill(false);
    invalidates = 0;
    irq_model = 0;
    irq_model_valid = false;
    first_slice_pending = false;
    prev_quiesce_valid = false;
    mem.error_ranges.clear();
    for (int i = 0; i < cycles; ++i) {
      if (apb_first && i == cycles - 1) {
        apb_write = false;
        apb_addr = HV_REG_ID;
        apb_strb = 0;
        apb_state = APB_SETUP;
      }
      tick();
    }
    top->rst_n = 1;
    in_reset = false;
    if (apb_first) {
      // the access phase falls in the first cycle after reset
      apb_state = APB_ACCESS;
      apb_waits = 0;
      uint64_t guard = 0;
      while (apb_state != APB_DONE && ++guard < 100) tick();
      apb_state = APB_IDLE;
      TB_CHECK(!apb_err && apb_rdata == HV_ID_VALUE, "first access after reset read %08x err %d", apb_rdata,
               apb_err);
    }
  }
};

// register reset values and access rules
void test_registers(Bench& b) {
  note("registers");
  b.hw_reset(5, true);
  uint32_t build = b.rd(HV_REG_BUILD);
  uint32_t want_build = b.avc ? HV_BUILD_AVC | HV_BUILD_H264 | HV_BUILD_JPEG | (16u << 8) | (8u << 16)
                              : HV_BUILD_H264 | HV_BUILD_MPEG2 | HV_BUILD_JPEG | (16u << 8) | (16u << 16);
  TB_CHECK(build == want_build, "BUILD %08x, expected %08x", build, want_build);
  TB_CHECK(b.rd(HV_REG_ID) == HV_ID_VALUE, "ID");
  for (uint32_t a : {HV_REG_CTRL, HV_REG_STATUS, HV_REG_IRQ_STATUS, HV_REG_IRQ_ENABLE}) {
    TB_CHECK(b.rd(a) == 0, "global register %04x not zero after reset", a);
  }
  for (int s : {0, 5, 15}) {
    for (uint32_t r = 0; r <= HV_S_DPB_BYTES; r += 4) {
      uint32_t v = b.rd(HV_STREAM_REG(s, r));
      uint32_t want = (r == HV_S_STATUS) ? HV_S_STATUS_IDLE : 0;
      TB_CHECK(v == want, "stream %d register %02x reads %08x after reset", s, r, v);
    }
    for (uint32_t i : {0u, 16u}) {
      TB_CHECK(b.rd(HV_DPB_LO(s, i)) == 0 && b.rd(HV_DPB_HI(s, i)) == 0, "dpb %d/%u not zero", s, i);
    }
  }

  // field masks
  const int s = 3;
  b.wr(HV_REG_IRQ_ENABLE, 0xFFFFFFFF);
  TB_CHECK(b.rd(HV_REG_IRQ_ENABLE) == 0x1FFFF, "IRQ_ENABLE mask");
  b.wr(HV_REG_IRQ_ENABLE, 0);
  struct Mask {
    uint32_t reg, mask;
  };
  for (Mask m : {Mask{HV_S_CFG, 0x1FF}, Mask{HV_S_SIZE, 0x01FF01FF}, Mask{HV_S_RING_LO, 0xFFFFFF00},
                 Mask{HV_S_RING_HI, 0xFF}, Mask{HV_S_RING_SIZE, 0x1FFF}, Mask{HV_S_TAIL, 0xFFF}}) {
    b.wr(HV_STREAM_REG(s, m.reg), 0xFFFFFFFF);
    uint32_t v = b.rd(HV_STREAM_REG(s, m.reg));
    TB_CHECK(v == m.mask, "stream register %02x reads %08x, expected %08x", m.reg, v, m.mask);
  }
  b.wr(HV_DPB_LO(s, 16), 0xFFFFFFFF);
  b.wr(HV_DPB_HI(s, 16), 0xFFFFFFFF);
  TB_CHECK(b.rd(HV_DPB_LO(s, 16)) == 0xFFFFFF00 && b.rd(HV_DPB_HI(s, 16)) == 0xFF, "dpb masks");
  TB_CHECK(b.rd(HV_DPB_LO(s, 15)) == 0 && b.rd(HV_DPB_LO(s + 1, 0)) == 0, "dpb neighbours written");

  // macroblocks and buffer bytes
  for (auto wh : {std::pair<uint32_t, uint32_t>{3, 3}, {120, 68}, {256, 256}, {17, 200}}) {
    b.wr(HV_STREAM_REG(s, HV_S_SIZE), HV_S_SIZE_VALUE(wh.first, wh.second));
    uint32_t v = b.rd(HV_STREAM_REG(s, HV_S_DPB_BYTES));
    TB_CHECK(v == HV_DPB_BYTES(wh.first, wh.second), "S_DPB_BYTES %u for %ux%u", v, wh.first, wh.second);
  }

  // strobes, unmapped addresses, read-only and write-only registers
  b.wr(HV_REG_IRQ_ENABLE, 0x5);
  TB_CHECK(b.wr_err(HV_REG_IRQ_ENABLE, 0xFFFF, 0x7), "partial strobe accepted");
  TB_CHECK(b.wr_err(HV_REG_IRQ_ENABLE, 0xFFFF, 0x0), "empty strobe accepted");
  TB_CHECK(b.rd(HV_REG_IRQ_ENABLE) == 0x5, "partial strobe write changed IRQ_ENABLE");
  for (uint32_t a : {0x0018u, 0x00FCu, 0x0138u, 0x013Cu, 0x04F8u, 0x0500u, 0x0800u, 0x1088u, 0x10FCu,
                     0x1F88u, 0x2000u, 0xFFFCu, 0x0102u, 0x1001u}) {
    uint32_t v = 0;
    TB_CHECK(b.rd_err(a, &v) && v == 0, "read of unmapped %04x: data %08x", a, v);
    TB_CHECK(b.wr_err(a, 0xFFFFFFFF), "write of unmapped %04x accepted", a);
  }
  b.wr(HV_REG_ID, 0);
  TB_CHECK(b.rd(HV_REG_ID) == HV_ID_VALUE, "ID writable");
  b.wr(HV_STREAM_REG(s, HV_S_CPL_POP), 1);
  TB_CHECK(b.rd(HV_STREAM_REG(s, HV_S_CTRL)) == 0 && b.rd(HV_STREAM_REG(s, HV_S_CPL_POP)) == 0,
           "write-only registers read back");
  TB_CHECK(HV_S_STATUS_CPL_COUNT(b.rd(HV_STREAM_REG(s, HV_S_STATUS))) == 0, "pop of empty fifo");
  b.wr(HV_STREAM_REG(s, HV_S_CTRL), HV_S_CTRL_CLOSE);
  TB_CHECK(b.rd(HV_STREAM_REG(s, HV_S_STATUS)) == HV_S_STATUS_IDLE, "close of an idle stream");

  // open rules
  Bench::StreamSetup c;
  c.ring_size = 4;
  b.configure(s, c);
  struct Bad {
    uint32_t reg, value;
  };
  for (Bad bad : {Bad{HV_S_SIZE, HV_S_SIZE_VALUE(2, 6)}, Bad{HV_S_SIZE, HV_S_SIZE_VALUE(257, 6)},
                  Bad{HV_S_SIZE, HV_S_SIZE_VALUE(8, 2)}, Bad{HV_S_SIZE, HV_S_SIZE_VALUE(8, 300)},
                  Bad{HV_S_RING_SIZE, 0}, Bad{HV_S_RING_SIZE, 4097}, Bad{HV_S_CFG, HV_S_CFG_N_DPB(18)},
                  Bad{HV_S_CFG, HV_S_CFG_N_DPB(0)}}) {
    uint32_t keep = b.rd(HV_STREAM_REG(s, bad.reg));
    b.wr(HV_STREAM_REG(s, bad.reg), bad.value);
    TB_CHECK(b.wr_err(HV_STREAM_REG(s, HV_S_CTRL), HV_S_CTRL_OPEN), "open accepted with %02x = %08x", bad.reg,
             bad.value);
    TB_CHECK(b.rd(HV_STREAM_REG(s, HV_S_STATUS)) == HV_S_STATUS_IDLE, "failed open changed the state");
    b.wr(HV_STREAM_REG(s, bad.reg), keep);
  }
  // jpeg may open without dpb entries, and a ring of 4096 entries is legal
  b.wr(HV_STREAM_REG(s, HV_S_CFG), HV_STD_JPEG);
  b.wr(HV_STREAM_REG(s, HV_S_RING_SIZE), 4096);
  b.wr(HV_STREAM_REG(s, HV_S_CTRL), HV_S_CTRL_OPEN);
  TB_CHECK(b.rd(HV_STREAM_REG(s, HV_S_STATUS)) & HV_S_STATUS_OPEN, "jpeg open without dpb");
  b.wr(HV_STREAM_REG(s, HV_S_CTRL), HV_S_CTRL_CLOSE);
  b.run(10);
  TB_CHECK(b.rd(HV_STREAM_REG(s, HV_S_STATUS)) == HV_S_STATUS_IDLE, "empty stream did not close");
  b.wr(HV_STREAM_REG(s, HV_S_CFG), b.streams[s].cfg);
  b.wr(HV_STREAM_REG(s, HV_S_RING_SIZE), c.ring_size);
  b.open(s);

  // configuration is locked while open
  for (uint32_t r : {HV_S_CFG, HV_S_SIZE, HV_S_RING_LO, HV_S_RING_HI, HV_S_RING_SIZE}) {
    uint32_t keep = b.rd(HV_STREAM_REG(s, r));
    TB_CHECK(b.wr_err(HV_STREAM_REG(s, r), ~keep), "write of %02x while open accepted", r);
    TB_CHECK(b.rd(HV_STREAM_REG(s, r)) == keep, "write of %02x while open changed it", r);
  }
  uint32_t keep_dpb = b.rd(HV_DPB_LO(s, 2));
  TB_CHECK(b.wr_err(HV_DPB_LO(s, 2), ~keep_dpb), "dpb write while open accepted");
  TB_CHECK(b.wr_err(HV_DPB_HI(s, 2), 0x12), "dpb write while open accepted");
  TB_CHECK(b.rd(HV_DPB_LO(s, 2)) == keep_dpb, "dpb write while open changed it");
  TB_CHECK(b.wr_err(HV_STREAM_REG(s, HV_S_CTRL), HV_S_CTRL_OPEN), "open of an open stream accepted");
  TB_CHECK(b.wr_err(HV_STREAM_REG(s, HV_S_TAIL), 4), "tail equal to the ring size accepted");
  TB_CHECK(b.wr_err(HV_STREAM_REG(s, HV_S_TAIL), 0xFFF), "tail above the ring size accepted");
  TB_CHECK(b.rd(HV_STREAM_REG(s, HV_S_TAIL)) == 0, "rejected tail write changed it");
  TB_CHECK(b.rd(HV_DPB_LO(s + 1, 2)) == 0 && !b.wr_err(HV_DPB_LO(s + 1, 2), 0x100), "other stream locked");
  b.close_and_wait(s);

  // engine reset with no picture in flight
  uint64_t pushes = b.pushes_total;
  b.wr(HV_REG_CTRL, 0);
  TB_CHECK(b.rd(HV_REG_STATUS) == 0, "CTRL write of zero started a reset");
  uint64_t clears = b.eng_clears;
  b.wr(HV_REG_CTRL, HV_CTRL_ENGINE_RESET);
  b.run_until([&] { return b.eng_clears > clears; }, 2000, "engine clear");
  b.run(4);
  TB_CHECK(b.rd(HV_REG_CTRL) == 0 && b.rd(HV_REG_STATUS) == 0, "engine reset did not finish");
  TB_CHECK(b.pushes_total == pushes, "engine reset without a picture posted a completion");
}

// 16 streams round robin, doorbells during completions, ring wrap, random results
void test_traffic(Bench& b) {
  note("traffic");
  b.hw_reset(3, true);
  b.wr(HV_REG_IRQ_ENABLE, 0x1FFFF);
  std::vector<int> all;
  for (int s = 0; s < 16; ++s) {
    Bench::StreamSetup c;
    c.nv12 = b.rng.p(0.5);
    c.interlaced = b.rng.p(0.3);
    c.n_dpb = static_cast<uint32_t>(b.rng.u(1, 17));
    c.width = static_cast<uint32_t>(b.rng.u(3, s == 0 ? 256 : 24));
    c.height = static_cast<uint32_t>(b.rng.u(3, s == 0 ? 256 : 24));
    c.ring_size = 8;
    b.setup_open(s, c);
    all.push_back(s);
  }

  // six pictures each, rung in stream order
  Bench::PicOptions o;
  for (int s = 0; s < 16; ++s) {
    for (int k = 0; k < 6; ++k) b.submit(s, b.make_pic(s, o), false);
  }
  size_t first = b.start_streams.size();
  for (int s = 0; s < 16; ++s) b.doorbell(s);
  size_t after_doorbells = b.start_streams.size();
  b.service_until_done(all, 400000);
  uint32_t irq_status = b.rd(HV_REG_IRQ_STATUS);
  TB_CHECK((irq_status & 0xFFFF) == 0xFFFF && irq_status == b.irq_model, "irq status after traffic %05x",
           irq_status);
  TB_CHECK(b.top->irq, "irq low with enabled status bits");
  b.wr(HV_REG_IRQ_STATUS, 0x1FFFF);
  b.run(2);
  TB_CHECK(!b.top->irq && b.rd(HV_REG_IRQ_STATUS) == 0, "irq status not cleared");

  // each window of 16 starts after the doorbells holds every stream
  const auto& order = b.start_streams;
  size_t from = std::max(first, after_doorbells) + 2;
  size_t to = first + 16 * 4;
  int windows = 0;
  for (size_t i = from; i + 16 <= to && i + 16 <= order.size(); ++i) {
    std::set<int> seen(order.begin() + static_cast<long>(i), order.begin() + static_cast<long>(i) + 16);
    TB_CHECK(seen.size() == 16, "round robin window at start %zu holds %zu streams", i, seen.size());
    ++windows;
  }
  TB_CHECK(windows >= 16, "only %d round robin windows checked", windows);

  // small rings, continuous doorbells and pops
  for (int s = 0; s < 16; ++s) {
    b.close_and_wait(s);
    Bench::StreamSetup c;
    c.nv12 = b.rng.p(0.5);
    c.n_dpb = static_cast<uint32_t>(b.rng.u(1, 17));
    c.width = static_cast<uint32_t>(b.rng.u(3, 16));
    c.height = static_cast<uint32_t>(b.rng.u(3, 16));
    c.ring_size = static_cast<uint32_t>(b.rng.u(2, 5));
    b.setup_open(s, c);
  }
  std::array<int, 16> left{};
  for (int s = 0; s < 16; ++s) left[s] = static_cast<int>(b.rng.u(6, 12));
  // a fast memory overlaps the next prefetch with the start of the current picture
  b.port.max_latency = 6;
  uint64_t end = g_cycle + 900000;
  for (;;) {
    bool busy = false;
    for (int s = 0; s < 16; ++s) {
      if (left[s] > 0 && b.ring_room(s) > 0) {
        b.submit(s, b.make_pic(s, o));
        --left[s];
      }
      if (b.rng.p(0.6)) b.service(s);
      if (b.rng.p(0.02)) b.port.max_latency = b.rng.p(0.5) ? 6 : 300;
      if (b.rng.p(0.05)) b.wr(HV_REG_IRQ_STATUS, static_cast<uint32_t>(b.rng.u(0, 0x1FFFF)));
      busy = busy || left[s] > 0 || !b.all_done(s);
    }
    if (!busy || g_cycle > end) break;
  }
  b.port.max_latency = 300;
  for (int s = 0; s < 16; ++s) {
    TB_CHECK(left[s] == 0 && b.all_done(s), "stream %d did not finish its pictures", s);
    uint32_t head = b.rd(HV_STREAM_REG(s, HV_S_HEAD));
    TB_CHECK(head == b.streams[s].tail, "stream %d head %u, tail %u", s, head, b.streams[s].tail);
  }
}

// a full completion fifo holds its stream back and no other
void test_cpl_full(Bench& b) {
  note("completion fifo full");
  b.hw_reset(3, true);
  for (int s : {0, 1}) {
    Bench::StreamSetup c;
    c.ring_size = 16;
    b.setup_open(s, c);
  }
  Bench::PicOptions o;
  o.max_slices = 3;
  StreamModel& sm = b.streams[0];
  auto started = [&] {
    int n = 0;
    for (const Pic& p : sm.pics) n += p.started;
    return n;
  };
  // alone, the stream stops with eight records and no picture of it in flight or prefetched
  for (int k = 0; k < 11; ++k) b.submit(0, b.make_pic(0, o));
  b.run(30000);
  uint32_t st = b.rd(HV_STREAM_REG(0, HV_S_STATUS));
  TB_CHECK(HV_S_STATUS_CPL_COUNT(st) == 8 && sm.pushes == 8, "full fifo holds %u records, %u pushed",
           HV_S_STATUS_CPL_COUNT(st), sm.pushes);
  TB_CHECK(b.rd(HV_STREAM_REG(0, HV_S_HEAD)) == 8, "head of the held stream");
  TB_CHECK(started() == 8, "%d pictures of the held stream started", started());
  // another stream passes it
  for (int k = 0; k < 14; ++k) b.submit(1, b.make_pic(1, o));
  b.service_until_done({1}, 300000);
  TB_CHECK(started() == 8 && sm.pushes == 8, "held stream moved while its fifo was full");
  b.service_until_done({0}, 200000);
}

// close with a picture in flight, aborts against pops, then reopen with new buffers
void test_close_reopen(Bench& b) {
  note("close and reopen");
  b.hw_reset(3, true);
  const int sc = 2, so = 5;
  Bench::StreamSetup c;
  c.ring_size = 16;
  b.setup_open(sc, c);
  b.setup_open(so, c);
  b.wr(HV_REG_IRQ_ENABLE, 0x1FFFF);
  Bench::PicOptions o;
  o.max_slices = 4;
  for (int round = 0; round < 8; ++round) {
    b.port.max_latency = (round & 1) ? 6 : 300;
    StreamModel& sm = b.streams[sc];
    // one record left unread, then a picture held in flight
    for (int k = 0; k < 14; ++k) b.submit(sc, b.make_pic(sc, o), false);
    for (int k = 0; k < 4; ++k) b.submit(so, b.make_pic(so, o), false);
    b.doorbell(sc);
    uint32_t base = sm.pushes;
    b.run_until([&] { return sm.pushes >= base + 1; }, 40000, "a picture of the closing stream");
    b.pipe.hold = true;
    b.run_until([&] { return b.inflight && b.inflight->stream == sc; }, 20000, "picture of the closing stream");
    b.doorbell(so);
    b.run(300);

    b.wr(HV_STREAM_REG(sc, HV_S_CTRL), HV_S_CTRL_CLOSE);
    uint64_t close_cycle = g_cycle;
    size_t log_mark = b.port.log.size();
    for (size_t i = sm.next_cpl; i < sm.pics.size(); ++i) {
      if (!sm.pics[i].started) sm.pics[i].close_pending = true;
    }
    uint32_t st = b.rd(HV_STREAM_REG(sc, HV_S_STATUS));
    TB_CHECK((st & 0xF) == (HV_S_STATUS_OPEN | HV_S_STATUS_CLOSING | HV_S_STATUS_ACTIVE),
             "status %08x of a closing stream with a picture in flight", st);
    TB_CHECK(b.wr_err(HV_STREAM_REG(sc, HV_S_CTRL), HV_S_CTRL_OPEN), "open while closing accepted");
    TB_CHECK(b.wr_err(HV_STREAM_REG(sc, HV_S_CFG), sm.cfg), "configuration while closing accepted");

    // the aborts follow each other closely: pop and clear against them without reading
    b.pipe.hold = false;
    uint32_t before = sm.pushes;
    b.run_until([&] { return sm.pushes > before; }, 20000, "completion of the picture in flight");
    // pushes come every third cycle and apb writes every fifth, so a burst of six aborts meets one
    bool aim_pops = (round & 1) != 0;
    for (int i = 0; i < 12; ++i) {
      if (i < 6 ? !aim_pops : (i & 1)) {
        b.wr(HV_REG_IRQ_STATUS, 0x1FFFF);
      } else {
        b.wr(HV_STREAM_REG(sc, HV_S_CPL_POP), 0);
      }
    }
    // both effects of a pop and a push in one cycle show in the oldest record
    b.run(200);
    uint32_t count = HV_S_STATUS_CPL_COUNT(b.rd(HV_STREAM_REG(sc, HV_S_STATUS)));
    uint32_t oldest = b.rd(HV_STREAM_REG(sc, HV_S_CPL_SEQ));
    TB_CHECK(count == 0 || oldest + count == sm.pushes, "oldest record %u with %u records after %u pushes",
             oldest, count, sm.pushes);
    uint32_t skip_to = count ? oldest : sm.pushes;
    while (sm.next_cpl < skip_to) {
      ++sm.next_cpl;
      ++sm.records_read;
    }
    b.close_and_wait(sc);
    TB_CHECK(b.all_done(sc), "closed stream left pictures");
    for (size_t i = log_mark; i < b.port.log.size(); ++i) {
      const ReqLog& r = b.port.log[i];
      bool in_ring = r.addr >= sm.ring_base && r.addr < sm.ring_base + 256ull * sm.ring_size;
      TB_CHECK(!(in_ring && r.cycle > close_cycle + 8), "ring of the closing stream read at %llx",
               (unsigned long long)r.addr);
    }

    // reopen with new buffers while the other stream decodes
    for (int k = 0; k < 3; ++k) b.submit(so, b.make_pic(so, o));
    b.run_until([&] { return b.inflight && b.inflight->stream == so; }, 40000, "picture of the other stream");
    Bench::StreamSetup n;
    n.ring_size = static_cast<uint32_t>(b.rng.u(3, 9));
    n.width = static_cast<uint32_t>(b.rng.u(3, 20));
    n.height = static_cast<uint32_t>(b.rng.u(3, 20));
    n.n_dpb = static_cast<uint32_t>(b.rng.u(1, 17));
    n.nv12 = b.rng.p(0.5);
    b.setup_open(sc, n);
    for (int k = 0; k < 2; ++k) b.submit(sc, b.make_pic(sc, o));
    b.service_until_done({sc, so}, 200000);
    bool new_ring_read = false;
    for (size_t i = log_mark; i < b.port.log.size(); ++i) new_ring_read |= b.port.log[i].addr == sm.ring_base;
    TB_CHECK(new_ring_read, "reopened stream did not read its new ring");
    b.close_and_wait(sc);
    b.setup_open(sc, c);
    if (b.cov_pop_push > 0 && b.cov_irq_set_clear > 0 && round >= 1) break;
  }
  TB_CHECK(b.cov_pop_push > 0, "no pop met a push of the same stream");
  TB_CHECK(b.cov_irq_set_clear > 0, "no interrupt clear met a set of the same bit");
  note("  pop during push %llu, irq clear during set %llu", (unsigned long long)b.cov_pop_push,
       (unsigned long long)b.cov_irq_set_clear);
}

// engine reset with a picture in flight and another stream's descriptor prefetched
void test_engine_reset(Bench& b) {
  note("engine reset");
  b.hw_reset(3, true);
  const int sa = 6, sb = 7;
  for (int s : {sa, sb}) {
    Bench::StreamSetup c;
    c.ring_size = 8;
    b.setup_open(s, c);
  }
  Bench::PicOptions o;
  o.max_slices = 6;
  for (int round = 0; round < 4; ++round) {
    b.port.max_latency = (round & 1) ? 6 : 300;
    b.pipe.hold = true;
    int first = (round & 1) ? sb : sa;
    int other = first == sa ? sb : sa;
    b.submit(first, b.make_pic(first, o));
    b.run_until([&] { return b.inflight != nullptr; }, 20000, "a picture in flight");
    for (int k = 0; k < 3; ++k) b.submit(other, b.make_pic(other, o));
    // wait until the other stream's next descriptor has been read
    uint64_t want = b.streams[other].pics[b.streams[other].next_cpl].desc_addr;
    b.run_until([&] { return b.port.last_read.count(want) != 0; }, 20000, "prefetch of the other stream");
    b.run(700);
    Pic* victim = b.inflight;
    uint64_t clears = b.eng_clears;
    size_t log_mark = b.port.log.size();
    // outstanding transactions of the pipeline keep the drain busy for a while
    b.drain_min = 150;
    b.wr(HV_REG_CTRL, HV_CTRL_ENGINE_RESET);
    TB_CHECK(b.rd(HV_REG_CTRL) == HV_CTRL_ENGINE_RESET, "CTRL does not show the engine reset");
    uint32_t st = b.rd(HV_REG_STATUS);
    TB_CHECK((st & HV_STATUS_ENGINE_RESET_BUSY) && (st & HV_STATUS_BUSY) &&
                 HV_STATUS_STREAM(st) == static_cast<uint32_t>(first),
             "status %08x during engine reset", st);
    TB_CHECK(b.rd(HV_STREAM_REG(sa, HV_S_CFG)) == b.streams[sa].cfg, "register read during engine reset");
    b.wr(HV_REG_CTRL, HV_CTRL_ENGINE_RESET);
    b.run_until([&] { return b.eng_clears > clears; }, 5000, "engine clear");
    TB_CHECK(b.eng_clears == clears + 1, "second engine reset request was not ignored");
    b.drain_min = 0;
    TB_CHECK(victim->completed && victim->eng_aborted, "picture in flight not aborted");
    b.run(3);
    TB_CHECK(b.rd(HV_REG_STATUS) == 0 && b.rd(HV_REG_CTRL) == 0, "engine reset did not finish");
    b.pipe.hold = false;
    for (int k = 0; k < 2; ++k) b.submit(first, b.make_pic(first, o));
    b.service_until_done({sa, sb}, 300000);
    bool reread = false;
    for (size_t i = log_mark; i < b.port.log.size(); ++i) reread |= b.port.log[i].addr == want;
    TB_CHECK(reread, "prefetched descriptor was not read again after the engine reset");
  }
}

// axi errors on ring, descriptor, slice-list and table reads
void test_axi_errors(Bench& b) {
  note("axi errors");
  b.hw_reset(3, true);
  const int sa = 8, sb = 9;
  for (int s : {sa, sb}) {
    Bench::StreamSetup c;
    c.ring_size = 16;
    c.nv12 = true;
    b.setup_open(s, c);
  }
  Bench::PicOptions o;
  o.max_slices = 9;
  o.p_scaling = 1.0;
  for (int round = 0; round < 3; ++round) {
    for (int kind = 0; kind < 5; ++kind) {
      b.port.max_latency = (kind & 1) ? 6 : 300;
      // a long picture of the other stream, so that the faulty one is prefetched behind it
      b.pipe.hold = true;
      b.submit(sb, b.make_pic(sb, o));
      b.run_until([&] { return b.inflight && b.inflight->stream == sb; }, 20000, "picture of stream b");
      Pic p = b.make_pic(sa, o);
      StreamModel& sm = b.streams[sa];
      uint64_t desc = sm.ring_base + 256ull * sm.tail;
      uint64_t bad = 0;
      switch (kind) {
        case 0: bad = desc + 16 * b.rng.u(0, 15); break;
        case 1: bad = p.list_addr + 16 * b.rng.u(0, 2 * std::min<size_t>(4, p.entries.size()) - 1); break;
        case 2: bad = p.scaling + 16 * b.rng.u(0, 13); break;
        case 3:
          while (p.entries.size() < 6) p = b.make_pic(sa, o);
          bad = p.list_addr + 32 * b.rng.u(4, p.entries.size() - 1);
          break;
        default: bad = desc + 16 * 9; break;
      }
      b.mem.error_ranges.push_back({bad, bad + 16});
      uint32_t seq = b.submit(sa, p, false);
      b.submit(sa, b.make_pic(sa, o));
      int want = (kind == 3) ? HV_CODE_OK : HV_CODE_AXI_ERROR;
      TB_CHECK(sm.pics[seq].static_code == want, "error case %d: reference status %d", kind,
               sm.pics[seq].static_code);
      b.run(1500);
      b.pipe.hold = false;
      b.service_until_done({sa, sb}, 300000);
      TB_CHECK(sm.pics[seq].started == (want == HV_CODE_OK), "error case %d: started %d", kind,
               sm.pics[seq].started);
      b.mem.error_ranges.clear();
    }
  }
}

// descriptor validation and unsupported content
void test_desc_errors(Bench& b) {
  note("descriptor validation");
  b.hw_reset(3, true);
  const int sn = 10, si = 11, sm2 = 12, sj = 13, sm4 = 14;
  Bench::StreamSetup c;
  c.ring_size = 64;
  c.nv12 = true;
  c.width = 10;
  c.height = 8;
  c.n_dpb = 4;
  b.setup_open(sn, c);
  c.nv12 = false;
  c.interlaced = true;
  b.setup_open(si, c);
  c.interlaced = false;
  c.std_code = HV_STD_MPEG2;
  b.setup_open(sm2, c);
  c.std_code = HV_STD_MPEG4;
  b.setup_open(sm4, c);
  c.std_code = HV_STD_JPEG;
  c.n_dpb = 0;
  b.setup_open(sj, c);
  Bench::PicOptions o;
  struct Case {
    const char* name;
    int stream;
    int code;
    std::function<void(Pic&)> mutate;
  };
  auto set_size = [](Pic& p, uint32_t w, uint32_t h) {
    p.desc[HV_D_SIZE] = w | (h << 16);
    p.desc[HV_D_BS_LEN] = std::min<uint32_t>(p.desc[HV_D_BS_LEN], w * h * 512 + 1024);
    p.desc[HV_D_SLICE_COUNT] = std::min<uint32_t>(p.desc[HV_D_SLICE_COUNT], w * h);
    p.entries.resize(p.desc[HV_D_SLICE_COUNT]);
  };
  auto set_crop = [](Pic& p, uint32_t x, uint32_t y, uint32_t w, uint32_t h) {
    p.desc[HV_D_CROP_XY] = x | (y << 16);
    p.desc[HV_D_CROP_WH] = w | (h << 16);
    p.desc[HV_D_OUT_PITCH] = (w + 15) & ~15u;
  };
  auto set_field = [](Pic& p, uint32_t structure) {
    uint32_t field_mbs = (p.desc[HV_D_SIZE] & 0x1FF) * ((p.desc[HV_D_SIZE] >> 16) / 2);
    p.desc[HV_D_CTRL] |= HV_D_CTRL_STRUCTURE(structure);
    p.desc[HV_D_BS_LEN] = std::min<uint32_t>(p.desc[HV_D_BS_LEN], field_mbs * 512 + 1024);
    p.desc[HV_D_SLICE_COUNT] = std::min<uint32_t>(p.desc[HV_D_SLICE_COUNT], std::max<uint32_t>(field_mbs, 1));
    p.entries.resize(p.desc[HV_D_SLICE_COUNT]);
  };
  auto mbs_of = [](const Pic& p) { return (p.desc[HV_D_SIZE] & 0x1FF) * (p.desc[HV_D_SIZE] >> 16); };
  std::vector<Case> cases = {
      {"valid", sn, HV_CODE_OK, [](Pic&) {}},
      {"standard", sn, HV_CODE_DESC_ERROR, [](Pic& p) { p.desc[HV_D_CTRL] |= HV_STD_MPEG2; }},
      {"width small", sn, HV_CODE_DESC_ERROR, [&](Pic& p) { set_size(p, 2, 5); set_crop(p, 0, 0, 16, 16); }},
      {"width large", sn, HV_CODE_DESC_ERROR, [&](Pic& p) { set_size(p, 11, 5); set_crop(p, 0, 0, 16, 16); }},
      {"height small", sn, HV_CODE_DESC_ERROR, [&](Pic& p) { set_size(p, 5, 2); set_crop(p, 0, 0, 16, 16); }},
      {"height large", sn, HV_CODE_DESC_ERROR, [&](Pic& p) { set_size(p, 5, 9); set_crop(p, 0, 0, 16, 16); }},
      {"full size", sn, HV_CODE_OK, [&](Pic& p) { set_size(p, 10, 8); set_crop(p, 0, 0, 160, 128); }},
      {"target dpb", sn, HV_CODE_DESC_ERROR,
       [](Pic& p) { p.desc[HV_D_CTRL] = (p.desc[HV_D_CTRL] & ~(0x1Fu << 16)) | HV_D_CTRL_TARGET_DPB(4); }},
      {"conceal dpb", sn, HV_CODE_DESC_ERROR,
       [](Pic& p) {
         p.desc[HV_D_CTRL] = (p.desc[HV_D_CTRL] & ~(0x1Fu << 21)) | HV_D_CTRL_CONCEAL_REF_VALID |
                             HV_D_CTRL_CONCEAL_REF_DPB(7);
       }},
      {"co-located dpb", sn, HV_CODE_DESC_ERROR, [](Pic& p) { p.desc[HV_D_COLOC] = 0x80u | 4u; }},
      {"co-located dpb unused", sn, HV_CODE_OK, [](Pic& p) { p.desc[HV_D_COLOC] = 7u; }},
      {"conceal dpb unused", sn, HV_CODE_OK,
       [](Pic& p) {
         p.desc[HV_D_CTRL] = (p.desc[HV_D_CTRL] & ~(HV_D_CTRL_CONCEAL_REF_VALID | (0x1Fu << 21))) |
                             HV_D_CTRL_CONCEAL_REF_DPB(7);
       }},
      {"field without interlace", sn, HV_CODE_DESC_ERROR,
       [](Pic& p) { p.desc[HV_D_CTRL] |= HV_D_CTRL_STRUCTURE(HV_STRUCT_TOP); }},
      {"mbaff without interlace", sn, HV_CODE_DESC_ERROR,
       [](Pic& p) { p.desc[HV_D_CTRL] |= HV_D_CTRL_STRUCTURE(HV_STRUCT_MBAFF); }},
      {"no slices", sn, HV_CODE_DESC_ERROR, [](Pic& p) { p.desc[HV_D_SLICE_COUNT] = 0; }},
      {"too many slices", sn, HV_CODE_DESC_ERROR, [&](Pic& p) { p.desc[HV_D_SLICE_COUNT] = mbs_of(p) + 1; }},
      {"bitstream length", sn, HV_CODE_DESC_ERROR, [&](Pic& p) { p.desc[HV_D_BS_LEN] = mbs_of(p) * 512 + 1025; }},
      {"bitstream length limit", sn, HV_CODE_OK, [&](Pic& p) { p.desc[HV_D_BS_LEN] = mbs_of(p) * 512 + 1024; }},
      {"crop width", sn, HV_CODE_DESC_ERROR, [&](Pic& p) { set_size(p, 5, 5); set_crop(p, 2, 0, 79, 80); }},
      {"crop height", sn, HV_CODE_DESC_ERROR, [&](Pic& p) { set_size(p, 5, 5); set_crop(p, 0, 4, 80, 77); }},
      {"crop full", sn, HV_CODE_OK, [&](Pic& p) { set_size(p, 5, 5); set_crop(p, 2, 4, 78, 76); }},
      {"crop x odd", sn, HV_CODE_DESC_ERROR, [&](Pic& p) { set_size(p, 5, 5); set_crop(p, 1, 0, 16, 16); }},
      {"crop y odd", sn, HV_CODE_DESC_ERROR, [&](Pic& p) { set_size(p, 5, 5); set_crop(p, 0, 3, 16, 16); }},
      {"crop empty", sn, HV_CODE_DESC_ERROR, [&](Pic& p) { set_size(p, 5, 5); set_crop(p, 0, 0, 0, 16); }},
      {"pitch small", sn, HV_CODE_DESC_ERROR,
       [&](Pic& p) { set_size(p, 5, 5); set_crop(p, 0, 0, 65, 16); p.desc[HV_D_OUT_PITCH] = 64; }},
      {"pitch unaligned", sn, HV_CODE_DESC_ERROR,
       [&](Pic& p) { set_size(p, 5, 5); set_crop(p, 0, 0, 64, 16); p.desc[HV_D_OUT_PITCH] = 72; }},
      {"luma unaligned", sn, HV_CODE_DESC_ERROR, [](Pic& p) { p.desc[HV_D_OUT_LUMA_LO] |= 8; }},
      {"chroma unaligned", sn, HV_CODE_DESC_ERROR, [](Pic& p) { p.desc[HV_D_OUT_CHROMA_LO] |= 4; }},
      {"tiled ignores pitch", si, HV_CODE_OK,
       [](Pic& p) { p.desc[HV_D_OUT_PITCH] = 3; p.desc[HV_D_OUT_LUMA_LO] |= 1; }},
      {"top field", si, HV_CODE_OK,
       [&](Pic& p) { set_size(p, 10, 8); set_field(p, HV_STRUCT_TOP); }},
      {"bottom field", si, HV_CODE_OK,
       [&](Pic& p) { set_size(p, 5, 4); set_crop(p, 0, 0, 80, 64); set_field(p, HV_STRUCT_BOTTOM); }},
      {"field odd height", si, HV_CODE_DESC_ERROR,
       [&](Pic& p) { set_size(p, 5, 7); set_crop(p, 0, 0, 16, 16); p.desc[HV_D_CTRL] |= HV_D_CTRL_STRUCTURE(HV_STRUCT_TOP); }},
      {"field odd height bottom", si, HV_CODE_DESC_ERROR,
       [&](Pic& p) { set_size(p, 4, 3); set_crop(p, 0, 0, 16, 16); p.desc[HV_D_CTRL] |= HV_D_CTRL_STRUCTURE(HV_STRUCT_BOTTOM); }},
      {"frame odd height interlaced", si, HV_CODE_OK, [&](Pic& p) { set_size(p, 5, 7); set_crop(p, 0, 0, 16, 16); }},
      {"field crop over the frame", si, HV_CODE_OK,
       [&](Pic& p) { set_size(p, 5, 6); set_crop(p, 0, 0, 80, 96); set_field(p, HV_STRUCT_TOP); }},
      {"mbaff", si, HV_CODE_OK,
       [&](Pic& p) { set_size(p, 5, 6); set_crop(p, 0, 0, 80, 96); p.desc[HV_D_CTRL] |= HV_D_CTRL_STRUCTURE(HV_STRUCT_MBAFF); }},
      {"mbaff odd height", si, HV_CODE_DESC_ERROR,
       [&](Pic& p) { set_size(p, 5, 7); set_crop(p, 0, 0, 16, 16); p.desc[HV_D_CTRL] |= HV_D_CTRL_STRUCTURE(HV_STRUCT_MBAFF); }},
      {"cabac", sn, HV_CODE_OK, [](Pic& p) { p.desc[HV_D_CTRL] |= HV_D_CTRL_CABAC; }},
      {"transform bypass", sn, HV_CODE_UNSUPPORTED, [](Pic& p) { p.desc[HV_D_CTRL] |= HV_D_CTRL_TRANSFORM_BYPASS; }},
      {"422", sn, HV_CODE_UNSUPPORTED,
       [](Pic& p) { p.desc[HV_D_CTRL] = (p.desc[HV_D_CTRL] & ~(3u << 8)) | HV_D_CTRL_CHROMA(HV_CHROMA_422); }},
      {"444", sn, HV_CODE_UNSUPPORTED,
       [](Pic& p) { p.desc[HV_D_CTRL] = (p.desc[HV_D_CTRL] & ~(3u << 8)) | HV_D_CTRL_CHROMA(HV_CHROMA_444); }},
      {"cabac and bad crop", sn, HV_CODE_DESC_ERROR,
       [&](Pic& p) { p.desc[HV_D_CTRL] |= HV_D_CTRL_CABAC; p.desc[HV_D_CROP_XY] |= 1; }},
      {"mpeg-2", sm2, b.avc ? HV_CODE_UNSUPPORTED : HV_CODE_OK, [](Pic& p) { p.desc[HV_D_CTRL] |= HV_STD_MPEG2; }},
      {"jpeg without tables", sj, HV_CODE_DESC_ERROR,
       [](Pic& p) { p.desc[HV_D_CTRL] |= HV_STD_JPEG; p.desc[HV_D_OUT_PITCH] = 1024; }},
      {"jpeg", sj, HV_CODE_OK,
       [&](Pic& p) {
         p.desc[HV_D_CTRL] |= HV_STD_JPEG | HV_D_CTRL_TARGET_DPB(9);
         p.desc[HV_D_QUANT_LO] = 0x1000;
         p.desc[HV_D_HUFF_LO] = 0x2000;
         set_size(p, 5, 3);
         set_crop(p, 0, 0, 80, 48);
         p.desc[HV_D_OUT_PITCH] = 1024;
         p.desc[HV_D_SLICE_COUNT] = 1;
         p.entries.resize(1);
       }},
      {"mpeg-4", sm4, HV_CODE_UNSUPPORTED, [](Pic& p) { p.desc[HV_D_CTRL] |= HV_STD_MPEG4; }},
      {"jpeg 444 pitch", sj, HV_CODE_DESC_ERROR,
       [&](Pic& p) {
         p.desc[HV_D_CTRL] |= HV_STD_JPEG;
         p.desc[HV_D_QUANT_LO] = 0x1000;
         p.desc[HV_D_HUFF_LO] = 0x2000;
         p.desc[HV_D_STD0] = 3u << 2;
         set_crop(p, 0, 0, 48, 48);
         p.desc[HV_D_OUT_PITCH] = 80;
       }},
  };
  for (int round = 0; round < 2; ++round) {
    for (const Case& cs : cases) {
      Pic p = b.make_pic(sn, o);
      if (cs.stream == sj || cs.stream == sm2 || cs.stream == sm4) {
        p.desc[HV_D_CTRL] &= ~((0x1Fu << 16) | (0x1Fu << 21) | HV_D_CTRL_CONCEAL_REF_VALID | 3u);
        p.desc[HV_D_CTRL] |= HV_D_CTRL_TARGET_DPB(1);
        p.desc[HV_D_COLOC] = 0;
      }
      cs.mutate(p);
      uint32_t seq = b.submit(cs.stream, p);
      int got = b.streams[cs.stream].pics[seq].static_code;
      TB_CHECK(got == cs.code, "case %s: reference status %d, intended %d", cs.name, got, cs.code);
    }
    b.service_until_done({sn, si, sm2, sj, sm4}, 600000);
  }

  // field pictures at the slice count and length limits of their own size
  Bench::PicOptions field_options;
  field_options.p_field = 1.0;
  field_options.min_slices = field_options.max_slices = 1000;
  for (int k = 0; k < 12; ++k) {
    Pic p = b.make_pic(si, field_options);
    uint32_t w = p.desc[HV_D_SIZE] & 0x1FF, h = p.desc[HV_D_SIZE] >> 16;
    uint32_t field_mbs = w * (h / 2);
    TB_CHECK((h & 1) == 0 && ((p.desc[HV_D_CTRL] >> 2) & 3) != HV_STRUCT_FRAME, "field picture not made");
    TB_CHECK(p.desc[HV_D_SLICE_COUNT] == field_mbs, "field picture with %u slices for %u macroblocks",
             p.desc[HV_D_SLICE_COUNT], field_mbs);
    Pic over = p;
    switch (k % 3) {
      case 0: over.desc[HV_D_SLICE_COUNT] = field_mbs + 1; break;
      case 1: over.desc[HV_D_BS_LEN] = field_mbs * 512 + 1025; break;
      default: over.desc[HV_D_SIZE] = w | ((h - 1) << 16); break;
    }
    if (k % 3 == 1) p.desc[HV_D_BS_LEN] = field_mbs * 512 + 1024;
    uint32_t seq = b.submit(si, p);
    TB_CHECK(b.streams[si].pics[seq].static_code == HV_CODE_OK, "field picture %d: reference status %d", k,
             b.streams[si].pics[seq].static_code);
    TB_CHECK(b.streams[si].pics[seq].pic_mbs == field_mbs, "field picture %d counts %u macroblocks", k,
             b.streams[si].pics[seq].pic_mbs);
    seq = b.submit(si, over);
    TB_CHECK(b.streams[si].pics[seq].static_code == HV_CODE_DESC_ERROR, "field picture %d over its limit: status %d",
             k, b.streams[si].pics[seq].static_code);
    b.service_until_done({sn, si, sm2, sj, sm4}, 600000);
  }

  // slice entries: other slice types, entries outside the bitstream and faulty reference tables
  o.p_slice_type = 0.3;
  o.p_out_of_range = 0.3;
  o.p_table_error = 0.1;
  uint64_t tables = b.ref_tables_checked;
  for (int k = 0; k < 40; ++k) b.submit(sn, b.make_pic(sn, o));
  b.service_until_done({sn, si, sm2, sj, sm4}, 600000);
  b.mem.error_ranges.clear();
  int inter = 0;
  for (const Pic& p : b.streams[sn].pics) inter += p.inter_slices;
  TB_CHECK(inter > 0, "no picture with P or B slices was decoded");
  TB_CHECK(b.ref_tables_checked > tables, "no reference table was checked");
  note("%llu reference tables checked", (unsigned long long)(b.ref_tables_checked - tables));
}

// jpeg descriptors: every sampling, the mcu grid, each validation error, table errors and streams mixed
// with h.264
void test_jpeg(Bench& b) {
  note("jpeg");
  b.hw_reset(3, true);
  const int sj = 2, sd = 3, sh = 4, sl = 5;
  Bench::StreamSetup c;
  c.std_code = HV_STD_JPEG;
  c.n_dpb = 0;
  c.width = 20;
  c.height = 12;
  c.ring_size = 64;
  b.setup_open(sj, c);
  c.n_dpb = 2;
  b.setup_open(sd, c);
  c.width = 256;
  c.height = 144;
  c.n_dpb = 0;
  c.ring_size = 8;
  b.setup_open(sl, c);
  Bench::StreamSetup ch264;
  ch264.nv12 = true;
  ch264.ring_size = 16;
  b.setup_open(sh, ch264);

  // every sampling at random sizes, with and without dpb entries
  uint64_t started = b.jpeg_started;
  for (int k = 0; k < 24; ++k) {
    Bench::JpegOptions o;
    o.sampling = k % 4;
    int s = (k % 3 == 0) ? sd : sj;
    uint32_t seq = b.submit(s, b.make_jpeg_pic(s, o));
    TB_CHECK(b.streams[s].pics[seq].static_code == HV_CODE_OK, "jpeg picture %d: reference status %d", k,
             b.streams[s].pics[seq].static_code);
  }
  b.service_until_done({sj, sd}, 2000000);

  // grids of the sizes that round differently, up to 4096x2304 4:4:4
  struct Size {
    int sampling;
    uint32_t w, h, cols, rows;
  };
  for (Size z : {Size{HV_CHROMA_422, 1920, 1080, 120, 135}, Size{HV_CHROMA_MONO, 600, 400, 75, 50},
                 Size{HV_CHROMA_444, 4096, 2304, 512, 288}, Size{HV_CHROMA_420, 33, 35, 3, 3},
                 Size{HV_CHROMA_420, 4096, 2304, 256, 144}, Size{HV_CHROMA_422, 49, 41, 4, 6},
                 Size{HV_CHROMA_MONO, 4095, 2303, 512, 288}, Size{HV_CHROMA_444, 47, 48, 6, 6}}) {
    Bench::JpegOptions o;
    o.sampling = z.sampling;
    o.width = z.w;
    o.height = z.h;
    uint32_t seq = b.submit(sl, b.make_jpeg_pic(sl, o));
    const Pic& p = b.streams[sl].pics[seq];
    Grid g = jpeg_grid(p.desc);
    TB_CHECK(g.cols == z.cols && g.rows == z.rows && p.pic_mbs == z.cols * z.rows,
             "jpeg %ux%u sampling %d: grid %ux%u", z.w, z.h, z.sampling, g.cols, g.rows);
    TB_CHECK(p.static_code == HV_CODE_OK, "jpeg %ux%u: reference status %d", z.w, z.h, p.static_code);
    b.service_until_done({sl}, 400000);
  }

  // validation errors, each beside its passing neighbour
  struct Case {
    const char* name;
    int code;
    int sampling;
    std::function<void(Pic&)> mutate;
  };
  auto mcus = [](const Pic& p) {
    Grid g = jpeg_grid(p.desc);
    return g.cols * g.rows;
  };
  // a smaller window also shortens the data to its own limit
  auto crop = [&](Pic& p, uint32_t w, uint32_t h) {
    p.desc[HV_D_CROP_WH] = w | (h << 16);
    p.desc[HV_D_SIZE] = ((w + 15) / 16) | (((h + 15) / 16) << 16);
    uint32_t len = std::min<uint32_t>(p.desc[HV_D_BS_LEN], mcus(p) * 2048 + 1024);
    uint64_t bs = addr40(p.desc[HV_D_BS_ADDR_LO], p.desc[HV_D_BS_ADDR_HI]);
    p.desc[HV_D_BS_LEN] = len;
    auto& e = p.entries[0];
    e[HV_E_DATA_LO] = static_cast<uint32_t>(bs);
    e[HV_E_DATA_HI] = (e[HV_E_DATA_HI] & ~0xFFu) | static_cast<uint32_t>((bs >> 32) & 0xFF);
    e[HV_E_END_LO] = static_cast<uint32_t>(bs + len);
    e[HV_E_END_HI] = static_cast<uint32_t>((bs + len) >> 32) & 0xFF;
  };
  std::vector<Case> cases = {
      {"gray with three components", HV_CODE_DESC_ERROR, HV_CHROMA_MONO, [](Pic& p) { p.desc[HV_D_STD0] |= 2; }},
      {"gray with two components", HV_CODE_DESC_ERROR, HV_CHROMA_MONO, [](Pic& p) { p.desc[HV_D_STD0] |= 1; }},
      {"4:2:0 with one component", HV_CODE_DESC_ERROR, HV_CHROMA_420, [](Pic& p) { p.desc[HV_D_STD0] &= ~3u; }},
      {"4:2:2 with two components", HV_CODE_DESC_ERROR, HV_CHROMA_422,
       [](Pic& p) { p.desc[HV_D_STD0] = (p.desc[HV_D_STD0] & ~3u) | 1; }},
      {"4:4:4 with four components", HV_CODE_DESC_ERROR, HV_CHROMA_444, [](Pic& p) { p.desc[HV_D_STD0] |= 3; }},
      {"crop x", HV_CODE_DESC_ERROR, -1, [](Pic& p) { p.desc[HV_D_CROP_XY] = 2; }},
      {"crop y", HV_CODE_DESC_ERROR, -1, [](Pic& p) { p.desc[HV_D_CROP_XY] = 2u << 16; }},
      {"no quantisation table", HV_CODE_DESC_ERROR, -1,
       [](Pic& p) { p.desc[HV_D_QUANT_LO] = 0; p.desc[HV_D_QUANT_HI] = 0; }},
      {"no huffman table", HV_CODE_DESC_ERROR, -1, [](Pic& p) { p.desc[HV_D_HUFF_LO] = 0; p.desc[HV_D_HUFF_HI] = 0; }},
      {"no slice", HV_CODE_DESC_ERROR, -1, [](Pic& p) { p.desc[HV_D_SLICE_COUNT] = 0; }},
      {"two slices", HV_CODE_DESC_ERROR, -1,
       [](Pic& p) { p.desc[HV_D_SLICE_COUNT] = 2; p.entries.push_back(p.entries[0]); }},
      {"length at the mcu limit", HV_CODE_OK, -1, [&](Pic& p) { p.desc[HV_D_BS_LEN] = mcus(p) * 2048 + 1024; }},
      {"length over the mcu limit", HV_CODE_DESC_ERROR, -1,
       [&](Pic& p) { p.desc[HV_D_BS_LEN] = mcus(p) * 2048 + 1025; }},
      // 4:4:4 has four mcus per macroblock, so this length is over a macroblock limit and within the mcu one
      {"4:4:4 length over the macroblock count", HV_CODE_OK, HV_CHROMA_444,
       [&](Pic& p) {
         crop(p, 64, 64);
         p.desc[HV_D_OUT_PITCH] = 128;
         p.desc[HV_D_BS_LEN] = 16 * 2048 + 1025;
       }},
      {"4:4:4 pitch of the luma row", HV_CODE_DESC_ERROR, HV_CHROMA_444,
       [&](Pic& p) { crop(p, 96, 40); p.desc[HV_D_OUT_PITCH] = 176; }},
      {"4:4:4 pitch of the chroma row", HV_CODE_OK, HV_CHROMA_444,
       [&](Pic& p) { crop(p, 96, 40); p.desc[HV_D_OUT_PITCH] = 192; }},
      {"4:2:2 pitch", HV_CODE_DESC_ERROR, HV_CHROMA_422, [&](Pic& p) { crop(p, 97, 40); p.desc[HV_D_OUT_PITCH] = 96; }},
      {"4:2:2 pitch rounded", HV_CODE_OK, HV_CHROMA_422, [&](Pic& p) { crop(p, 97, 40); p.desc[HV_D_OUT_PITCH] = 112; }},
      {"pitch unaligned", HV_CODE_DESC_ERROR, -1, [](Pic& p) { p.desc[HV_D_OUT_PITCH] += 8; }},
      {"luma unaligned", HV_CODE_DESC_ERROR, -1, [](Pic& p) { p.desc[HV_D_OUT_LUMA_LO] |= 4; }},
      {"chroma unaligned", HV_CODE_DESC_ERROR, HV_CHROMA_MONO, [](Pic& p) { p.desc[HV_D_OUT_CHROMA_LO] |= 2; }},
      {"width over the stream", HV_CODE_DESC_ERROR, -1, [&](Pic& p) { crop(p, 16 * 20 + 1, 40); }},
      {"width of the stream", HV_CODE_OK, HV_CHROMA_MONO,
       [&](Pic& p) { crop(p, 16 * 20, 40); p.desc[HV_D_OUT_PITCH] = 16 * 20; }},
      {"crop beyond d_size", HV_CODE_DESC_ERROR, -1,
       [](Pic& p) { p.desc[HV_D_SIZE] = 3 | (3u << 16); p.desc[HV_D_CROP_WH] = 49 | (40u << 16); }},
      {"d_size too small", HV_CODE_DESC_ERROR, -1,
       [](Pic& p) { p.desc[HV_D_SIZE] = 2 | (3u << 16); p.desc[HV_D_CROP_WH] = 32 | (40u << 16); }},
      {"crop empty", HV_CODE_DESC_ERROR, -1, [](Pic& p) { p.desc[HV_D_CROP_WH] &= 0xFFFFu << 16; }},
      {"entry type reserved", HV_CODE_OK, -1, [](Pic& p) { p.entries[0][HV_E_SLICE] |= 3; }},
      {"entry outside the data", HV_CODE_OK, -1,
       [](Pic& p) { p.entries[0][HV_E_END_LO] = p.desc[HV_D_BS_ADDR_LO] + p.desc[HV_D_BS_LEN] + 1; }},
  };
  for (int round = 0; round < 2; ++round) {
    for (const Case& cs : cases) {
      Bench::JpegOptions o;
      o.sampling = cs.sampling;
      Pic p = b.make_jpeg_pic(sj, o);
      cs.mutate(p);
      uint32_t seq = b.submit(sj, p);
      int got = b.streams[sj].pics[seq].static_code;
      TB_CHECK(got == cs.code, "case %s: reference status %d, intended %d", cs.name, got, cs.code);
      if (b.ring_room(sj) < 8) b.service_until_done({sj}, 2000000);
    }
    b.service_until_done({sj}, 2000000);
  }

  // read errors on either table complete the picture at once, without a start
  for (int k = 0; k < 8; ++k) {
    Pic p = b.make_jpeg_pic(sj, Bench::JpegOptions());
    uint64_t table = (k & 1) ? addr40(p.desc[HV_D_HUFF_LO], p.desc[HV_D_HUFF_HI]) & ~15ull
                             : addr40(p.desc[HV_D_QUANT_LO], p.desc[HV_D_QUANT_HI]) & ~15ull;
    uint64_t bad = table + 16 * b.rng.u(0, (k & 1) ? 127 : 15);
    b.mem.error_ranges.push_back({bad, bad + 16});
    uint64_t before = b.jpeg_started;
    uint32_t seq = b.submit(sj, p);
    TB_CHECK(b.streams[sj].pics[seq].static_code == HV_CODE_AXI_ERROR, "table error %d: reference status %d", k,
             b.streams[sj].pics[seq].static_code);
    b.service_until_done({sj}, 400000);
    TB_CHECK(b.jpeg_started == before, "jpeg picture with a table error started");
    b.mem.error_ranges.clear();
  }

  // h.264 and jpeg pictures in turn, one at a time and then with both rings full
  Bench::PicOptions ho;
  for (int k = 0; k < 6; ++k) {
    b.submit(sh, b.make_pic(sh, ho));
    b.service_until_done({sh}, 400000);
    b.submit(sj, b.make_jpeg_pic(sj, Bench::JpegOptions()));
    b.service_until_done({sj}, 400000);
  }
  for (int k = 0; k < 10; ++k) {
    b.submit(sh, b.make_pic(sh, ho));
    b.submit(sj, b.make_jpeg_pic(sj, Bench::JpegOptions()));
  }
  b.service_until_done({sh, sj}, 4000000);
  int switches = 0;
  for (size_t i = 1; i < b.start_streams.size(); ++i) {
    int prev = b.start_streams[i - 1], next = b.start_streams[i];
    if ((prev == sh && next == sj) || (prev == sj && next == sh)) ++switches;
  }
  TB_CHECK(switches >= 20, "%d switches between h.264 and jpeg pictures", switches);
  TB_CHECK(b.jpeg_started > started, "no jpeg picture started");
  note("%llu jpeg pictures started, %d switches with h.264", (unsigned long long)(b.jpeg_started - started),
       switches);
}

// mpeg-2 descriptors: frame and field pictures, the matrices, validation, table errors and streams mixed
// with h.264 and jpeg. The avc build completes every valid one with UNSUPPORTED.
void test_mpeg2(Bench& b) {
  note("mpeg-2");
  b.hw_reset(3, true);
  const int sp = 6, si = 7, sh = 8, sj = 9;
  Bench::StreamSetup c;
  c.std_code = HV_STD_MPEG2;
  c.width = 22;
  c.height = 18;
  c.n_dpb = 3;
  c.ring_size = 64;
  c.nv12 = true;
  b.setup_open(sp, c);
  c.nv12 = false;
  c.interlaced = true;
  c.n_dpb = 6;
  b.setup_open(si, c);
  Bench::StreamSetup ch264;
  ch264.ring_size = 16;
  ch264.nv12 = true;
  b.setup_open(sh, ch264);
  Bench::StreamSetup cj;
  cj.std_code = HV_STD_JPEG;
  cj.n_dpb = 0;
  cj.width = 20;
  cj.height = 12;
  cj.ring_size = 16;
  b.setup_open(sj, cj);
  const int valid = b.avc ? HV_CODE_UNSUPPORTED : HV_CODE_OK;

  // random frame and field pictures in both streams
  uint64_t started = b.mpeg2_started;
  Bench::Mpeg2Options o;
  o.max_entries = 3;
  int fields = 0;
  for (int k = 0; k < 40; ++k) {
    int s = (k & 1) ? si : sp;
    uint32_t seq = b.submit(s, b.make_mpeg2_pic(s, o));
    const Pic& p = b.streams[s].pics[seq];
    uint32_t structure = (p.desc[HV_D_CTRL] >> 2) & 3;
    fields += structure != HV_STRUCT_FRAME;
    TB_CHECK(p.static_code == valid, "mpeg-2 picture %d: reference status %d", k, p.static_code);
    if (b.ring_room(s) < 8) b.service_until_done({sp, si}, 2000000);
  }
  b.service_until_done({sp, si}, 2000000);
  b.mem.error_ranges.clear();
  TB_CHECK(fields > 0, "no mpeg-2 field picture made");
  int fenced = 0;
  for (int s : {sp, si}) {
    for (const Pic& p : b.streams[s].pics) fenced += p.ref_fence && p.started;
  }
  if (!b.avc) TB_CHECK(fenced > 0, "no mpeg-2 picture with a reference above n_dpb started");
  if (!b.avc) TB_CHECK(b.mpeg2_started == started + 40, "%llu of 40 mpeg-2 pictures started",
                       (unsigned long long)(b.mpeg2_started - started));

  // validation, each beside its passing neighbour
  struct Case {
    const char* name;
    int stream;
    int code;
    std::function<void(Pic&)> mutate;
  };
  auto frame = [](Pic& p) { p.desc[HV_D_CTRL] &= ~(3u << 2); };
  auto field_mbs = [](const Pic& p) { return (p.desc[HV_D_SIZE] & 0x1FF) * ((p.desc[HV_D_SIZE] >> 16) / 2); };
  auto frame_mbs = [](const Pic& p) { return (p.desc[HV_D_SIZE] & 0x1FF) * (p.desc[HV_D_SIZE] >> 16); };
  auto structure = [](Pic& p, uint32_t st, uint32_t h) {
    p.desc[HV_D_CTRL] = (p.desc[HV_D_CTRL] & ~(3u << 2)) | HV_D_CTRL_STRUCTURE(st);
    p.desc[HV_D_SIZE] = (p.desc[HV_D_SIZE] & 0x1FF) | (h << 16);
    p.desc[HV_D_CROP_XY] = 0;
    p.desc[HV_D_CROP_WH] = 16 | (16u << 16);
    p.desc[HV_D_BS_LEN] = std::min<uint32_t>(p.desc[HV_D_BS_LEN], 512 * (p.desc[HV_D_SIZE] & 0x1FF) + 1024);
  };
  std::vector<Case> cases = {
      {"frame", sp, valid, [](Pic&) {}},
      {"frame in an interlaced stream", si, valid, frame},
      {"top field", si, valid, [&](Pic& p) { structure(p, HV_STRUCT_TOP, 6); }},
      {"bottom field", si, valid, [&](Pic& p) { structure(p, HV_STRUCT_BOTTOM, 18); }},
      {"field with an odd height", si, HV_CODE_DESC_ERROR, [&](Pic& p) { structure(p, HV_STRUCT_TOP, 7); }},
      {"frame with an odd height", si, valid, [&](Pic& p) { structure(p, HV_STRUCT_FRAME, 7); }},
      {"mbaff", si, HV_CODE_DESC_ERROR, [&](Pic& p) { structure(p, HV_STRUCT_MBAFF, 6); }},
      {"field in a progressive stream", sp, HV_CODE_DESC_ERROR, [&](Pic& p) { structure(p, HV_STRUCT_BOTTOM, 6); }},
      {"i picture", sp, valid, [](Pic& p) { p.desc[HV_D_STD0] &= ~3u; }},
      {"p picture", sp, valid, [](Pic& p) { p.desc[HV_D_STD0] = (p.desc[HV_D_STD0] & ~3u) | 1; }},
      {"b picture", sp, valid, [](Pic& p) { p.desc[HV_D_STD0] = (p.desc[HV_D_STD0] & ~3u) | 2; }},
      {"d picture", sp, HV_CODE_UNSUPPORTED, [](Pic& p) { p.desc[HV_D_STD0] |= 3; }},
      {"d picture with a bad crop", sp, HV_CODE_DESC_ERROR,
       [](Pic& p) { p.desc[HV_D_STD0] |= 3; p.desc[HV_D_CROP_XY] |= 1; }},
      {"references above n_dpb", sp, valid, [](Pic& p) { p.desc[HV_D_REFS] = 31 | (17u << 8); }},
      {"i picture with references above n_dpb", sp, valid,
       [](Pic& p) { p.desc[HV_D_STD0] &= ~3u; p.desc[HV_D_REFS] = 3 | (3u << 8); }},
      {"p picture with a backward reference above n_dpb", sp, valid,
       [](Pic& p) { p.desc[HV_D_STD0] = (p.desc[HV_D_STD0] & ~3u) | 1; p.desc[HV_D_REFS] = 2 | (3u << 8); }},
      {"b picture with a backward reference above n_dpb", sp, valid,
       [](Pic& p) { p.desc[HV_D_STD0] = (p.desc[HV_D_STD0] & ~3u) | 2; p.desc[HV_D_REFS] = 2 | (3u << 8); }},
      {"target dpb", sp, HV_CODE_DESC_ERROR,
       [](Pic& p) { p.desc[HV_D_CTRL] = (p.desc[HV_D_CTRL] & ~(0x1Fu << 16)) | HV_D_CTRL_TARGET_DPB(3); }},
      {"conceal dpb", sp, HV_CODE_DESC_ERROR,
       [](Pic& p) { p.desc[HV_D_CTRL] |= HV_D_CTRL_CONCEAL_REF_VALID | HV_D_CTRL_CONCEAL_REF_DPB(3); }},
      {"standard of the stream", sh, HV_CODE_DESC_ERROR, [](Pic&) {}},
      {"matrices at address 0", sp, valid,
       [&](Pic& p) {
         p.desc[HV_D_QUANT_LO] = 0;
         p.desc[HV_D_QUANT_HI] = 0;
         for (int i = 0; i < 128; ++i) b.mem.wr8(i, static_cast<uint8_t>(b.rng.u(0, 255)));
       }},
      {"three entries", sp, valid,
       [&](Pic& p) {
         p.list_addr = b.alloc_list(96);
         p.desc[HV_D_SLICE_LIST_LO] = static_cast<uint32_t>(p.list_addr);
         p.desc[HV_D_SLICE_LIST_HI] = static_cast<uint32_t>(p.list_addr >> 32);
         p.entries.resize(3, p.entries[0]);
         p.desc[HV_D_SLICE_COUNT] = 3;
         b.mem.error_ranges.push_back({p.list_addr + 32, p.list_addr + 96});
       }},
      {"no entry", sp, HV_CODE_DESC_ERROR, [](Pic& p) { p.desc[HV_D_SLICE_COUNT] = 0; }},
      {"entries over the macroblocks", sp, HV_CODE_DESC_ERROR,
       [&](Pic& p) { p.desc[HV_D_SLICE_COUNT] = frame_mbs(p) + 1; }},
      {"entries over the field macroblocks", si, HV_CODE_DESC_ERROR,
       [&](Pic& p) { structure(p, HV_STRUCT_TOP, 6); p.desc[HV_D_SLICE_COUNT] = field_mbs(p) + 1; }},
      {"length at the limit", sp, valid, [&](Pic& p) { frame(p); p.desc[HV_D_BS_LEN] = frame_mbs(p) * 512 + 1024; }},
      {"length over the limit", sp, HV_CODE_DESC_ERROR,
       [&](Pic& p) { frame(p); p.desc[HV_D_BS_LEN] = frame_mbs(p) * 512 + 1025; }},
      {"field length over the limit", si, HV_CODE_DESC_ERROR,
       [&](Pic& p) { structure(p, HV_STRUCT_BOTTOM, 8); p.desc[HV_D_BS_LEN] = field_mbs(p) * 512 + 1025; }},
      {"entry outside the data", sp, valid,
       [](Pic& p) { p.entries[0][HV_E_END_LO] = p.desc[HV_D_BS_ADDR_LO] + p.desc[HV_D_BS_LEN] + 1; }},
      {"pitch small", sp, HV_CODE_DESC_ERROR,
       [](Pic& p) { p.desc[HV_D_OUT_PITCH] = (p.desc[HV_D_CROP_WH] & 0x1FFF) - 1; }},
      {"tiled ignores pitch", si, valid, [](Pic& p) { p.desc[HV_D_OUT_PITCH] = 3; }},
  };
  Bench::Mpeg2Options one;
  one.p_field = 0.0;
  for (int round = 0; round < 2; ++round) {
    for (const Case& cs : cases) {
      int make_stream = cs.stream == sh ? sp : cs.stream;
      Pic p = b.make_mpeg2_pic(make_stream, one);
      cs.mutate(p);
      uint32_t seq = b.submit(cs.stream, p);
      int got = b.streams[cs.stream].pics[seq].static_code;
      TB_CHECK(got == cs.code, "case %s: reference status %d, intended %d", cs.name, got, cs.code);
      if (b.ring_room(sp) < 8 || b.ring_room(si) < 8 || b.ring_room(sh) < 4) {
        b.service_until_done({sp, si, sh}, 2000000);
      }
    }
    b.service_until_done({sp, si, sh}, 2000000);
    b.mem.error_ranges.clear();
  }

  // a read error on the matrices completes the picture at once, without a start
  for (int k = 0; k < 6; ++k) {
    Pic p = b.make_mpeg2_pic(sp, one);
    uint64_t quant = addr40(p.desc[HV_D_QUANT_LO], p.desc[HV_D_QUANT_HI]) & ~15ull;
    uint64_t bad = quant + 16 * b.rng.u(0, 7);
    b.mem.error_ranges.push_back({bad, bad + 16});
    uint64_t before = b.mpeg2_started;
    uint32_t seq = b.submit(sp, p);
    int want = b.avc ? HV_CODE_UNSUPPORTED : HV_CODE_AXI_ERROR;
    TB_CHECK(b.streams[sp].pics[seq].static_code == want, "matrix error %d: reference status %d", k,
             b.streams[sp].pics[seq].static_code);
    b.service_until_done({sp}, 400000);
    TB_CHECK(b.mpeg2_started == before, "mpeg-2 picture with a matrix error started");
    b.mem.error_ranges.clear();
  }

  // mpeg-2, h.264 and jpeg pictures in turn, each with its own table words
  size_t mark = b.start_streams.size();
  Bench::PicOptions ho;
  for (int k = 0; k < 6; ++k) {
    b.submit(sh, b.make_pic(sh, ho));
    b.service_until_done({sh}, 400000);
    b.submit(sp, b.make_mpeg2_pic(sp, o));
    b.service_until_done({sp}, 400000);
    b.submit(sj, b.make_jpeg_pic(sj, Bench::JpegOptions()));
    b.service_until_done({sj}, 400000);
    b.submit(si, b.make_mpeg2_pic(si, o));
    b.service_until_done({si}, 400000);
  }
  for (int k = 0; k < 12; ++k) {
    int s = (k % 3 == 0) ? sh : (k % 3 == 1) ? si : sj;
    if (s == sh) b.submit(sh, b.make_pic(sh, ho));
    if (s == si) b.submit(si, b.make_mpeg2_pic(si, o));
    if (s == sj) b.submit(sj, b.make_jpeg_pic(sj, Bench::JpegOptions()));
    b.submit(sp, b.make_mpeg2_pic(sp, o));
  }
  b.service_until_done({sp, si, sh, sj}, 4000000);
  b.mem.error_ranges.clear();
  int switches = 0;
  for (size_t i = mark + 1; i < b.start_streams.size(); ++i) {
    int prev = b.start_streams[i - 1], next = b.start_streams[i];
    bool prev_m2 = prev == sp || prev == si, next_m2 = next == sp || next == si;
    if (prev_m2 != next_m2) ++switches;
  }
  if (!b.avc) TB_CHECK(switches >= 24, "%d switches between mpeg-2 and other pictures", switches);
  note("%llu mpeg-2 pictures started, %d switches with h.264 and jpeg",
       (unsigned long long)(b.mpeg2_started - started), switches);
}

// hardware reset in the middle of traffic
void test_hw_reset(Bench& b) {
  note("hardware reset");
  for (int round = 0; round < 3; ++round) {
    b.hw_reset(3, true);
    std::vector<int> list;
    for (int s = 0; s < 16; s += 3) {
      Bench::StreamSetup c;
      c.ring_size = 8;
      b.setup_open(s, c);
      list.push_back(s);
    }
    b.wr(HV_REG_IRQ_ENABLE, 0x1FFFF);
    Bench::PicOptions o;
    for (int s : list) {
      for (int k = 0; k < 5; ++k) b.submit(s, b.make_pic(s, o));
    }
    b.run(b.rng.u(500, 6000));
    b.hw_reset(static_cast<int>(b.rng.u(1, 4)), true);
    for (int s = 0; s < 16; ++s) {
      TB_CHECK(b.rd(HV_STREAM_REG(s, HV_S_STATUS)) == HV_S_STATUS_IDLE, "stream %d not idle after reset", s);
      TB_CHECK(b.rd(HV_STREAM_REG(s, HV_S_HEAD)) == 0, "stream %d head after reset", s);
      TB_CHECK(b.rd(HV_STREAM_REG(s, HV_S_CFG)) == 0, "stream %d configuration after reset", s);
    }
    TB_CHECK(b.rd(HV_REG_IRQ_STATUS) == 0 && b.rd(HV_REG_IRQ_ENABLE) == 0 && b.rd(HV_REG_STATUS) == 0,
             "global registers after reset");
    uint64_t pushes = b.pushes_total;
    b.run(3000);
    TB_CHECK(b.pushes_total == pushes && b.inflight == nullptr, "activity after reset without streams");
  }
  // traffic resumes after the last reset
  Bench::StreamSetup c;
  b.setup_open(4, c);
  Bench::PicOptions o;
  for (int k = 0; k < 4; ++k) b.submit(4, b.make_pic(4, o));
  b.service_until_done({4}, 100000);
}

// four slices hold their slots at once, and the fifth waits for one to come back
void test_slots(Bench& b) {
  note("slice slots");
  b.hw_reset(3, true);
  const int s = 14;
  Bench::StreamSetup c;
  c.ring_size = 4;
  b.setup_open(s, c);
  Bench::PicOptions o;
  o.max_slices = 9;
  o.min_slices = 6;
  for (int round = 0; round < 2; ++round) {
    b.pipe.free_budget = 0;
    b.submit(s, b.make_pic(s, o));
    bool four = b.run_until([&] { return b.inflight && b.pipe.slices_taken == 4; }, 20000,
                            "four slices with no slot returned");
    int held = 0;
    for (bool busy : b.pipe.slot_busy) held += busy;
    TB_CHECK(held == static_cast<int>(b.pipe.slices_taken), "%d distinct slots held by %zu slices", held,
             b.pipe.slices_taken);
    for (int i = 0; four && i < 300; ++i) {
      b.tick();
      if (b.top->slice_valid || b.pipe.slices_taken != 4) {
        fail("slice offered while all four slots are held");
        break;
      }
    }

    // one slot comes back, and the fifth slice must take it
    b.pipe.free_budget = 1;
    if (four) b.run_until([&] { return b.pipe.slices_taken == 5; }, 5000, "fifth slice after a slot came back");
    b.pipe.free_budget = -1;
    b.service_until_done({s}, 200000);
  }
}

}  // namespace

int main(int argc, char** argv) {
  uint64_t seed = 1;
  bool avc = false;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = std::strtoull(argv[i] + 6, nullptr, 0);
    if (std::strcmp(argv[i], "+avc") == 0) avc = true;
  }
  Verilated::commandArgs(argc, argv);
  Bench b(seed);
  b.avc = avc;
  note("%s build", avc ? "avc" : "full");
  test_registers(b);
  test_traffic(b);
  test_cpl_full(b);
  test_close_reopen(b);
  test_engine_reset(b);
  test_axi_errors(b);
  test_desc_errors(b);
  test_jpeg(b);
  test_mpeg2(b);
  test_hw_reset(b);
  test_slots(b);

  auto stats = [](const std::vector<uint64_t>& v, const char* what) {
    if (v.empty()) {
      fail("no %s measured", what);
      return;
    }
    uint64_t lo = *std::min_element(v.begin(), v.end()), hi = *std::max_element(v.begin(), v.end());
    note("%s: min %llu max %llu cycles over %zu switches", what, (unsigned long long)lo, (unsigned long long)hi,
         v.size());
  };
  stats(b.lat_slice, "quiesce to first slice command");
  stats(b.lat_tbl, "quiesce to last table word");
  b.top->final();
  note("%d checks, %d errors, %llu cycles, seed %llu", g_checks, g_errors, (unsigned long long)g_cycle,
       (unsigned long long)seed);
  if (g_errors != 0 || g_checks == 0) {
    note("FAIL");
    return 1;
  }
  note("PASS");
  return 0;
}
