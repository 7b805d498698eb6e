// Random CABAC streams for the unit testbench. Bins are coded with the
// reference model's encoder and contexts, residual blocks with the
// binarization and context selection of ITU-T H.264, clause 9.3.2 and 9.3.3.1.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <vector>

#include "cabac_res_enc.h"
#include "hv_cabac.h"
#include "svdpi.h"

namespace {

using cabac_tb::Block;
using cabac_tb::encode_block;

constexpr uint64_t kMemBase = 0x2a00000000ull;

enum Kind { kNone = 0, kDecision = 1, kBypass = 2, kTerminate = 3, kInit = 4, kAlign = 5, kRaw8 = 6, kJob = 8 };

struct Req {
  int kind = kNone;
  int ctx = 0;
  int value = 0;  // bin, raw byte or job number
};


std::mt19937_64 rng;
uint32_t rnd(uint32_t n) { return n ? (uint32_t)(rng() % n) : 0; }

std::vector<uint8_t> mem;
std::vector<Req> reqs;
std::vector<Block> blocks;
hv::CabacCtx ctx[hv::CABAC_NUM_CTX];
int stream_slice_type = 2, stream_idc = 0, stream_qp = 26;
int mismatches = 0;
uint64_t bins_checked = 0, blocks_checked = 0;

// clause 7.4.1: 0x03 after two zero bytes ahead of a byte of 0x00 to 0x03
std::vector<uint8_t> escape(const std::vector<uint8_t>& rbsp) {
  std::vector<uint8_t> out;
  int zeros = 0;
  for (uint8_t b : rbsp) {
    if (zeros >= 2 && b <= 3) {
      out.push_back(3);
      zeros = 0;
    }
    out.push_back(b);
    zeros = b == 0 ? zeros + 1 : 0;
  }
  return out;
}

int random_level() {
  uint32_t r = rnd(100);
  int mag;
  if (r < 55)
    mag = 1;
  else if (r < 80)
    mag = 2 + rnd(3);
  else if (r < 93)
    mag = 5 + rnd(12);
  else if (r < 98)
    mag = 15 + rnd(200);
  else
    mag = 1 + rnd(30000);
  return rnd(2) ? -mag : mag;
}

Block random_block() {
  static const int kMax[6] = {16, 15, 16, 4, 15, 64};
  Block b;
  b.cat = rnd(6);
  b.field = rnd(2);
  b.cbf_inc = rnd(4);
  b.max_coeff = kMax[b.cat];
  b.coef.assign(b.max_coeff, 0);
  int density = rnd(4);
  for (int i = 0; i < b.max_coeff; ++i) {
    bool put = density == 0 ? rnd(8) == 0 : density == 1 ? rnd(3) == 0 : density == 2 ? rnd(3) != 0 : true;
    if (put) b.coef[i] = random_level();
  }
  if (rnd(10) == 0) b.coef.assign(b.max_coeff, 0);
  if (rnd(8) == 0) b.coef[b.max_coeff - 1] = random_level();
  // an 8x8 block has no coded_block_flag in 4:2:0, so it holds at least one level
  if (b.cat == 5) {
    bool any = false;
    for (int v : b.coef) any = any || v != 0;
    if (!any) b.coef[rnd(64)] = random_level();
  }
  return b;
}

// bias per context so that states reach both ends of the range
std::vector<int> bias;

void push(int kind, int ctx_idx, int value) { reqs.push_back({kind, ctx_idx, value}); }

}  // namespace

extern "C" {

void tb_seed(int seed) { rng.seed((uint64_t)seed * 0x9e3779b97f4a7c15ull + 7); }

int tb_rand(int n) { return (int)rnd((uint32_t)n); }

int tb_mem(long long addr) {
  uint64_t a = (uint64_t)addr;
  if (a < kMemBase || a >= kMemBase + mem.size()) return 0;
  return mem[a - kMemBase];
}

// expected state of a context after initialisation, pStateIdx * 2 + valMPS
int tb_ctx_expect(int slice_type, int idc, int qp, int idx) {
  hv::CabacCtx c[hv::CABAC_NUM_CTX];
  hv::cabac_init_contexts(c, slice_type, idc, qp);
  return c[idx].state * 2 + c[idx].mps;
}

// mode 0: random bins over every context, mode 1: residual blocks, mode 2: PCM breaks,
// mode 3: residual blocks only, for throughput
// table_sel 0 to 2 picks cabac_init_idc of a P or B slice, 3 an I slice
void tb_new_stream(int mode, int qp_mode, int tail, int table_sel, long long* data_addr, long long* end_addr,
                   int* slice_type, int* idc, int* qp, int* count) {
  reqs.clear();
  blocks.clear();
  stream_slice_type = table_sel == 3 ? 2 : (int)rnd(2);
  stream_idc = table_sel == 3 ? (int)rnd(3) : table_sel;
  stream_qp = qp_mode == 0 ? 0 : qp_mode == 1 ? 51 : (int)rnd(52);
  hv::cabac_init_contexts(ctx, stream_slice_type, stream_idc, stream_qp);
  bias.resize(hv::CABAC_NUM_CTX);
  for (int i = 0; i < hv::CABAC_NUM_CTX; ++i) {
    uint32_t r = rnd(4);
    bias[i] = r == 0 ? 1 : r == 1 ? 99 : r == 2 ? 50 : (int)rnd(100);
  }

  hv::CabacEncoder enc;
  enc.start();
  push(kInit, 0, 0);
  int units = mode == 0 ? 4000 : mode == 2 ? 600 : 120;
  for (int u = 0; u < units; ++u) {
    uint32_t r = rnd(100);
    bool as_block = mode == 3 || (mode == 1 && r >= 15) || (mode == 2 && r < 10);
    if (as_block) {
      Block b = random_block();
      encode_block(enc, ctx, b);
      push(kJob, 0, (int)blocks.size());
      blocks.push_back(b);
      continue;
    }
    if (mode == 2 && r >= 97) {
      // a PCM break: terminate, alignment, raw bytes and a new engine
      enc.terminate(1);
      push(kTerminate, 0, 1);
      while (!enc.byte_aligned()) enc.put_bits(0, 1);
      push(kAlign, 0, 0);
      int n = 1 + rnd(40);
      for (int k = 0; k < n; ++k) {
        int v = rnd(256);
        enc.put_bits(v, 8);
        push(kRaw8, 0, v);
      }
      enc.start();
      push(kInit, 0, 0);
    } else if (r < 75) {
      // runs on one context exercise the forwarding of a context just written
      int c = rnd(hv::CABAC_NUM_CTX);
      int run = rnd(3) == 0 ? 1 + rnd(12) : 1;
      for (int k = 0; k < run; ++k) {
        int b = (int)rnd(100) < bias[c];
        enc.decision(ctx[c], b);
        push(kDecision, c, b);
      }
    } else if (r < 95) {
      int b = rnd(2);
      enc.bypass(b);
      push(kBypass, 0, b);
    } else {
      enc.terminate(0);
      push(kTerminate, 0, 0);
    }
  }
  enc.terminate(1);
  push(kTerminate, 0, 1);
  enc.finish();

  std::vector<uint8_t> rbsp = enc.bytes();
  // cabac_zero_words after the slice data, or a stray byte that must be caught
  int zero_words = tail == 1 ? 1 + rnd(40) : 0;
  for (int k = 0; k < zero_words; ++k) {
    rbsp.push_back(0);
    rbsp.push_back(0);
  }
  if (tail == 2) {
    rbsp.push_back(0);
    rbsp.push_back(1 << rnd(8));
  }
  std::vector<uint8_t> nal = escape(rbsp);
  if (zero_words) nal.push_back(3);  // a NAL unit never ends in a zero byte
  int lead = 16 + rnd(64);
  mem.assign(lead, 0xa5);
  mem.insert(mem.end(), nal.begin(), nal.end());
  mem.resize(mem.size() + 256, 0x5a);
  *data_addr = (long long)(kMemBase + lead);
  *end_addr = (long long)(kMemBase + lead + nal.size());
  *slice_type = stream_slice_type;
  *idc = stream_idc;
  *qp = stream_qp;
  *count = (int)reqs.size();
}

void tb_req(int k, int* kind, int* ctx_idx) {
  *kind = reqs[k].kind;
  *ctx_idx = reqs[k].ctx;
}

void tb_job(int j, int* cat, int* field, int* cbf_inc, int* max_coeff) {
  const Block& b = blocks[j];
  *cat = b.cat;
  *field = b.field;
  *cbf_inc = b.cbf_inc;
  *max_coeff = b.max_coeff;
}

int tb_got_bin(int k, int bin, int raw) {
  const Req& r = reqs[k];
  int want = r.kind == kRaw8 ? r.value : r.kind == kAlign ? 0 : r.value;
  int got = r.kind == kRaw8 ? raw : bin;
  if (r.kind == kInit) return 0;
  ++bins_checked;
  if (got != want) {
    if (++mismatches < 10) printf("bin %d kind %d ctx %d: got %d expected %d\n", k, r.kind, r.ctx, got, want);
    return 1;
  }
  return 0;
}

// levels arrive in 4x4 raster order, or as four quadrants of the 8x8 raster
int tb_got_block(int j, int coded, const svBitVecVal* levels) {
  const Block& b = blocks[j];
  int want[64];
  bool any = cabac_tb::place_levels(b, want);
  int bad = coded != (any ? 1 : 0);
  for (int p = 0; p < 64; ++p) {
    int16_t got = (int16_t)((levels[p / 2] >> (16 * (p % 2))) & 0xffff);
    if (got != want[p]) bad = 1;
  }
  ++blocks_checked;
  if (bad) {
    if (++mismatches < 10) {
      printf("block %d cat %d field %d coded %d:", j, b.cat, b.field, coded);
      for (int i = 0; i < b.max_coeff; ++i) printf(" %d", b.coef[i]);
      printf("\n");
    }
    return 1;
  }
  return 0;
}

int tb_summary() {
  printf("%llu bins and %llu blocks checked, %d mismatches\n", (unsigned long long)bins_checked,
         (unsigned long long)blocks_checked, mismatches);
  return bins_checked > 0 && blocks_checked > 0 && mismatches == 0;
}
}
