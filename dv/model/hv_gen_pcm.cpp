#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "hv_syntax.h"

using namespace hv;

struct BitWriter {
  std::vector<uint8_t> rbsp;
  uint32_t cur = 0;
  int n = 0;
  void u(int bits, uint32_t v) {
    for (int i = bits - 1; i >= 0; --i) {
      cur = (cur << 1) | ((v >> i) & 1);
      if (++n == 8) {
        rbsp.push_back((uint8_t)cur);
        cur = 0;
        n = 0;
      }
    }
  }
  void ue(uint32_t v) {
    uint32_t x = v + 1;
    int len = 0;
    while ((x >> len) > 1) ++len;
    u(len, 0);
    u(len + 1, x);
  }
  void se(int v) { ue(v <= 0 ? (uint32_t)(-2 * v) : (uint32_t)(2 * v - 1)); }
  void bits(const char* s) {
    for (; *s; ++s) u(1, *s == '1');
  }
  bool aligned() const { return n == 0; }
  void trailing() {
    u(1, 1);
    while (n) u(1, 0);
  }
};

static std::vector<uint8_t> nal_bytes(int ref_idc, int type, const std::vector<uint8_t>& rbsp) {
  std::vector<uint8_t> o = {0, 0, 0, 1, (uint8_t)((ref_idc << 5) | type)};
  int zeros = 0;
  for (uint8_t b : rbsp) {
    if (zeros >= 2 && b <= 3) {
      o.push_back(3);
      zeros = 0;
    }
    o.push_back(b);
    zeros = b == 0 ? zeros + 1 : 0;
  }
  return o;
}

// coeff_token of TotalCoeff 0 and of one trailing one
static const char* ct00(int nC) { return nC < 2 ? "1" : nC < 4 ? "11" : nC < 8 ? "1111" : "000011"; }
static const char* ct11(int nC) { return nC < 2 ? "01" : nC < 4 ? "10" : nC < 8 ? "1110" : "000001"; }

int main(int argc, char** argv) {
  if (argc < 3) {
    fprintf(stderr, "usage: hv_gen_pcm template.264 out.264 [qp] [seed] [field]\n");
    return 2;
  }
  int qp = argc > 3 ? atoi(argv[3]) : 36;
  unsigned seed = argc > 4 ? (unsigned)atoi(argv[4]) : 1;
  bool field = argc > 5 && !strcmp(argv[5], "field");
  // total_zeros of TotalCoeff 1, table 9-7
  static const char* tz1[16] = {"1", "011", "010", "0011", "0010", "00011", "00010", "000011", "000010",
                                "0000011", "0000010", "00000011", "00000010", "000000011", "000000010", "000000001"};

  // parameter sets of the template
  FILE* f = fopen(argv[1], "rb");
  if (!f) return 1;
  std::vector<uint8_t> in;
  uint8_t buf[4096];
  size_t k;
  while ((k = fread(buf, 1, sizeof buf, f)) > 0) in.insert(in.end(), buf, buf + k);
  fclose(f);
  SpanMem mem(in.data(), in.size(), 0);
  std::vector<NalUnit> nals = split_annexb(in.data(), in.size(), 0);
  static Sps sps_t[32];
  static Pps pps_t[256];
  std::vector<uint8_t> out;
  for (auto& n : nals) {
    std::string err;
    BitReader br(&mem, n.addr + 1, n.addr + n.size);
    if (n.nal_unit_type == 7 || n.nal_unit_type == 8) {
      if (n.nal_unit_type == 7) {
        Sps s;
        if (parse_sps(br, s, err)) sps_t[s.seq_parameter_set_id] = s;
      } else {
        Pps p;
        if (parse_pps(br, sps_t, p, err)) pps_t[p.pic_parameter_set_id] = p;
      }
      out.insert(out.end(), {0, 0, 0, 1});
      out.insert(out.end(), in.begin() + n.addr, in.begin() + n.addr + n.size);
    }
  }
  const Pps& pps = pps_t[0];
  const Sps& sps = sps_t[pps.seq_parameter_set_id];
  if (!pps.valid || !sps.valid || pps.entropy_coding_mode_flag || (field && sps.frame_mbs_only_flag) ||
      sps.mb_adaptive_frame_field_flag) {
    fprintf(stderr, "template must be a CAVLC stream (frame_mbs_only_flag 0 for fields, no MBAFF)\n");
    return 1;
  }
  int W = sps.PicWidthInMbs(), H = sps.FrameHeightInMbs() / (field ? 2 : 1), N = W * H;
  int split = N / 2 + 1;
  bool mono = sps.chroma_format_idc == 0;

  // Two pictures of two slices each. A field stream makes each picture an
  // IDR top field and a non-IDR reference bottom field.
  srand(seed);
  for (int pic = 0; pic < (field ? 4 : 2); ++pic) {
    int par = field ? pic % 2 : 0;  // 1 for a bottom field
    bool idr = !field || par == 0;
    std::vector<int> kind(N), total(N * 16, 0), slice(N);
    for (int s = 0; s < 2; ++s) {
      // slice header
      BitWriter bw;
      int first = s ? split : 0, last = s ? N : split;
      bw.ue(first);
      bw.ue(7);  // I, all slices of the picture
      bw.ue(0);
      bw.u(sps.log2_max_frame_num_minus4 + 4, 0);
      if (!sps.frame_mbs_only_flag) {
        bw.u(1, field);
        if (field) bw.u(1, par);
      }
      if (idr) bw.ue(field ? pic / 2 : pic);  // idr_pic_id
      if (sps.pic_order_cnt_type == 0) {
        bw.u(sps.log2_max_pic_order_cnt_lsb_minus4 + 4, par);
        if (pps.bottom_field_pic_order_in_frame_present_flag && !field) bw.se(0);
      }
      if (sps.pic_order_cnt_type == 1 && !sps.delta_pic_order_always_zero_flag) {
        bw.se(0);
        if (pps.bottom_field_pic_order_in_frame_present_flag && !field) bw.se(0);
      }
      if (pps.redundant_pic_cnt_present_flag) bw.ue(0);
      if (idr) {
        bw.u(1, 0);  // no_output_of_prior_pics_flag
        bw.u(1, 0);  // long_term_reference_flag
      } else {
        bw.u(1, 0);  // adaptive_ref_pic_marking_mode_flag
      }
      bw.se(qp - 26 - pps.pic_init_qp_minus26);
      if (pps.deblocking_filter_control_present_flag) {
        bw.ue(0);
        bw.se(pic ? 2 : 0);
        bw.se(pic ? -1 : 0);
      }

      // macroblocks
      for (int a = first; a < last; ++a) {
        slice[a] = s;
        int x = a % W, y = a / W;
        int r = rand() % 10;
        int kd = r < 4 ? 0 : r < 7 ? 1 : 2;  // 0 I_PCM, 1 Intra16x16 DC, 2 I_NxN
        kind[a] = kd;
        auto nc = [&](int blk) {
          static const int bx[16] = {0, 1, 0, 1, 2, 3, 2, 3, 0, 1, 0, 1, 2, 3, 2, 3};
          static const int by[16] = {0, 0, 1, 1, 0, 0, 1, 1, 2, 2, 3, 3, 2, 2, 3, 3};
          auto idx = [](int xx, int yy) { return 8 * (yy / 2) + 4 * (xx / 2) + 2 * (yy % 2) + (xx % 2); };
          int X = bx[blk], Y = by[blk];
          bool aa = false, ab = false;
          int na = 0, nb = 0;
          if (X > 0) {
            aa = true;
            na = total[a * 16 + idx(X - 1, Y)];
          } else if (x > 0 && slice[a - 1] == s && a - 1 >= first) {
            aa = true;
            na = total[(a - 1) * 16 + idx(3, Y)];
          }
          if (Y > 0) {
            ab = true;
            nb = total[a * 16 + idx(X, Y - 1)];
          } else if (y > 0 && a - W >= first) {
            ab = true;
            nb = total[(a - W) * 16 + idx(X, 3)];
          }
          return aa && ab ? (na + nb + 1) >> 1 : aa ? na : ab ? nb : 0;
        };
        if (kd == 0) {
          bw.ue(25);
          while (!bw.aligned()) bw.u(1, 0);
          // pattern 0 puts emulation prevention bytes into the samples
          int pattern = rand() % 4;
          int nsamp = mono ? 256 : 384;
          for (int i = 0; i < nsamp; ++i) {
            int v;
            if (pattern == 0)
              v = (i % 7 < 3) ? 0 : (i % 7 == 3 ? rand() % 4 : rand() % 256);
            else if (pattern == 1)
              v = rand() % 256;
            else if (pattern == 2)
              v = (i * 3 + x * 17) & 255;
            else
              v = (i & 16) ? 255 : 0;
            bw.u(8, (uint32_t)v);
          }
          for (int b = 0; b < 16; ++b) total[a * 16 + b] = 16;
        } else if (kd == 1) {
          bw.ue(3);  // I_16x16_2_0_0
          if (!mono) bw.ue(0);
          bw.se(0);
          bw.bits(ct00(nc(0)));  // empty Intra16x16DCLevel
        } else {
          // I_NxN with every mode predicted and one level at a random scan
          // position in each 4x4 block of 8x8 block 0
          bw.ue(0);
          bool t8 = pps.transform_8x8_mode_flag && (rand() & 1);
          if (pps.transform_8x8_mode_flag) bw.u(1, t8);
          for (int b = 0; b < (t8 ? 4 : 16); ++b) bw.u(1, 1);
          if (!mono) bw.ue(0);
          bw.ue(mono ? 10 : 29);  // coded_block_pattern 1
          bw.se((rand() % 5) - 2);
          for (int b = 0; b < 4; ++b) {
            int pos = rand() % 16;
            bw.bits(ct11(nc(b)));
            bw.u(1, rand() & 1);  // sign
            bw.bits(tz1[pos]);    // total_zeros = pos
            total[a * 16 + b] = 1;
          }
        }
      }

      bw.trailing();
      std::vector<uint8_t> nb = nal_bytes(3, idr ? 5 : 1, bw.rbsp);
      out.insert(out.end(), nb.begin(), nb.end());
    }
  }
  FILE* o = fopen(argv[2], "wb");
  if (!o) return 1;
  fwrite(out.data(), 1, out.size(), o);
  fclose(o);
  return 0;
}
