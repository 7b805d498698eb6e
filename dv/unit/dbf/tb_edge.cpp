#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>

#include "Vtb_hv_dbf_edge.h"
#include "dbf_golden.h"
#include "hv_tables.h"
#include "verilated.h"

namespace {

struct Vector {
  uint16_t tag;
  bool chroma;
  int bs[4];
  int index_a, index_b;
  int pix[4][8];  // p3 p2 p1 p0 q0 q1 q2 q3
};

std::mt19937 rng(12345);
int rnd(int n) { return static_cast<int>(rng() % static_cast<unsigned>(n)); }
int clip(int v) { return v < 0 ? 0 : (v > 255 ? 255 : v); }

// Samples around a step, with differences scaled to land on either side of
// the alpha and beta thresholds.
void make_line(int* line, int alpha, int beta) {
  const int mode = rnd(4);
  if (mode == 0) {
    for (int i = 0; i < 8; i++) line[i] = rnd(256);
    return;
  }
  const int base = rnd(256);
  const int step = alpha > 0 ? rnd(alpha + 4) - (alpha + 4) / 2 : rnd(9) - 4;
  const int spread = beta + 2;
  line[3] = clip(base);
  line[4] = clip(base + step);
  for (int i = 2; i >= 0; i--) line[i] = clip(line[i + 1] + rnd(2 * spread + 1) - spread);
  for (int i = 5; i < 8; i++) line[i] = clip(line[i - 1] + rnd(2 * spread + 1) - spread);
  if (mode == 3) {
    // flat sides, large step: strong filter candidates
    for (int i = 0; i < 3; i++) line[i] = clip(line[3] + rnd(3) - 1);
    for (int i = 5; i < 8; i++) line[i] = clip(line[4] + rnd(3) - 1);
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Vtb_hv_dbf_edge* top = new Vtb_hv_dbf_edge;

  std::deque<Vector> pending;
  long checked_lines = 0, errors = 0, filtered_lines = 0, strong_lines = 0;
  long bs_lines[5] = {0, 0, 0, 0, 0};
  uint16_t tag = 0;

  auto tick = [&]() {
    top->clk = 0;
    top->eval();
    top->clk = 1;
    top->eval();
  };

  top->rst_n = 0;
  top->in_valid = 0;
  tick();
  tick();
  top->rst_n = 1;
  tick();

  // every chroma flag, bS, indexA and indexB, three vectors each, then random lines with mixed bS
  std::deque<Vector> work;
  for (int chroma = 0; chroma < 2; chroma++)
    for (int bs = 0; bs <= 4; bs++)
      for (int ia = 0; ia < 52; ia++)
        for (int ib = 0; ib < 52; ib++)
          for (int rep = 0; rep < 3; rep++) {
            Vector v;
            v.chroma = chroma;
            v.index_a = ia;
            v.index_b = ib;
            for (int l = 0; l < 4; l++) v.bs[l] = bs;
            work.push_back(v);
          }
  for (int n = 0; n < 100000; n++) {
    Vector v;
    v.chroma = rnd(2);
    v.index_a = rnd(52);
    v.index_b = rnd(52);
    for (int l = 0; l < 4; l++) v.bs[l] = rnd(5);
    work.push_back(v);
  }

  const int latency_cycles = 64;
  long cycle = 0;
  while (!work.empty() || cycle < latency_cycles || !pending.empty()) {
    const bool send = !work.empty() && rnd(8) != 0;
    if (send) {
      Vector v = work.front();
      work.pop_front();
      v.tag = tag++;
      // chroma lines use p1..q1 only, the outer samples are arbitrary
      for (int l = 0; l < 4; l++) make_line(v.pix[l], hv::kAlpha[v.index_a], hv::kBeta[v.index_b]);
      pending.push_back(v);
      top->in_valid = 1;
      top->in_tag = v.tag;
      top->in_chroma = v.chroma;
      uint32_t bs_word = 0;
      for (int l = 0; l < 4; l++) bs_word |= static_cast<uint32_t>(v.bs[l]) << (3 * l);
      top->in_bs = bs_word;
      top->in_index_a = v.index_a;
      top->in_index_b = v.index_b;
      for (int l = 0; l < 4; l++)
        for (int k = 0; k < 8; k++) {
          const int bit = (l * 8 + k) * 8;
          const int word = bit / 32, sh = bit % 32;
          top->in_pix[word] = (top->in_pix[word] & ~(0xffu << sh)) | (static_cast<uint32_t>(v.pix[l][k]) << sh);
        }
    } else {
      top->in_valid = 0;
    }
    tick();
    cycle++;
    top->in_valid = 0;
    top->eval();
    if (top->out_valid) {
      if (pending.empty()) {
        std::printf("ERROR: output with no vector outstanding\n");
        errors++;
        break;
      }
      const Vector v = pending.front();
      pending.pop_front();
      if (top->out_tag != v.tag) {
        std::printf("ERROR: tag %u expected %u\n", top->out_tag, v.tag);
        errors++;
      }
      for (int l = 0; l < 4; l++) {
        int p[4], q[4];
        for (int i = 0; i < 4; i++) {
          p[i] = v.pix[l][3 - i];
          q[i] = v.pix[l][4 + i];
        }
        const bool f = dbf::filter_line(p, q, v.chroma, v.bs[l], v.index_a, v.index_b);
        int expect[8];
        for (int i = 0; i < 4; i++) {
          expect[3 - i] = p[i];
          expect[4 + i] = q[i];
        }
        if (f) {
          filtered_lines++;
          if (!v.chroma && v.bs[l] == 4 && (expect[1] != v.pix[l][1] || expect[6] != v.pix[l][6])) strong_lines++;
        }
        bs_lines[v.bs[l]]++;
        for (int k = 0; k < 8; k++) {
          const int bit = (l * 8 + k) * 8;
          const int got = (top->out_pix[bit / 32] >> (bit % 32)) & 0xff;
          if (got != expect[k]) {
            if (errors < 20)
              std::printf("ERROR: tag %u line %d sample %d chroma %d bs %d ia %d ib %d: got %d expected %d\n", v.tag,
                          l, k, v.chroma, v.bs[l], v.index_a, v.index_b, got, expect[k]);
            errors++;
          }
        }
        checked_lines++;
      }
    }
    if (cycle > 10000000) break;
  }
  if (!pending.empty()) {
    std::printf("ERROR: %zu vectors never came out\n", pending.size());
    errors++;
  }
  std::printf("edge: %ld lines checked, %ld filtered, %ld strong, per bS %ld %ld %ld %ld %ld\n", checked_lines,
              filtered_lines, strong_lines, bs_lines[0], bs_lines[1], bs_lines[2], bs_lines[3], bs_lines[4]);
  // the stimulus must reach both filter branches, otherwise the comparison proves little
  if (filtered_lines < checked_lines / 10 || strong_lines < 1000) {
    std::printf("ERROR: stimulus did not exercise the filter enough\n");
    errors++;
  }
  delete top;
  if (errors) {
    std::printf("edge: FAIL (%ld errors)\n", errors);
    return 1;
  }
  std::printf("edge: PASS\n");
  return 0;
}
