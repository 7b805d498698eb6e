#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "hv_descriptor.h"
#include "hv_driver.h"
#include "hv_model.h"

using namespace hv;

static int failed = 0, passed = 0;
static void check(bool ok, const char* file, unsigned seq, const std::string& what) {
  if (ok) {
    ++passed;
  } else {
    ++failed;
    if (failed < 50) fprintf(stderr, "FAIL %s picture %u: %s\n", file, seq, what.c_str());
  }
}

int main(int argc, char** argv) {
  int zeros_cases = 0, desc_errors = 0;
  for (int fi = 1; fi < argc; ++fi) {
    const char* path = argv[fi];
    FILE* f = fopen(path, "rb");
    if (!f) {
      fprintf(stderr, "cannot read %s\n", path);
      ++failed;
      continue;
    }
    std::vector<uint8_t> data;
    uint8_t buf[65536];
    size_t n;
    while ((n = fread(buf, 1, sizeof buf, f)) > 0) data.insert(data.end(), buf, buf + n);
    fclose(f);
    const uint64_t base = 0x12340000ull;
    SpanMem mem(data.data(), data.size(), base);
    H264Driver drv;
    std::vector<NalUnit> nals = split_annexb(data.data(), data.size(), base);
    auto run = [&]() {
      while (!drv.events.empty()) {
        DriverEvent ev = drv.events.front();
        drv.events.pop_front();
        if (ev.kind != DriverEvent::DECODE) continue;

        // serialise and read back
        PictureJob a = ev.job;
        MemImage img;
        uint64_t desc = 0x100000000ull + 0x1000ull * (a.seq % 16);
        serialise_job(a, img, desc, 0x200000000ull);
        PictureJob b;
        std::string err;
        StreamConfig sc;
        sc.interlaced = true;
        int st = read_job(img, desc, sc, b, err);

        // status
        unsigned s = a.seq;
        bool supported = !a.cabac && a.structure == PIC_FRAME && a.chroma <= 1 && !a.transform_bypass;
        bool desc_error = a.width_mbs < 3 || a.height_mbs < 3 || (uint64_t)a.bs_len > (uint64_t)a.pic_mbs * 512 + 1024;
        int expect = desc_error ? STATUS_DESC_ERROR : supported ? STATUS_OK : STATUS_UNSUPPORTED;
        check(st == expect, path, s, "read_job status " + std::to_string(st) + " " + err);

        // status with CABAC decoding enabled
        PictureJob c;
        std::string cabac_err;
        int cabac_st = read_job(img, desc, sc, c, cabac_err, true);
        bool cabac_supported = a.structure == PIC_FRAME && a.chroma <= 1 && !a.transform_bypass;
        int cabac_expect = desc_error ? STATUS_DESC_ERROR : cabac_supported ? STATUS_OK : STATUS_UNSUPPORTED;
        check(cabac_st == cabac_expect, path, s, "read_job status with CABAC " + std::to_string(cabac_st) + " " + cabac_err);

        // status with field and MBAFF decoding enabled as well
        PictureJob f;
        std::string field_err;
        int field_st = read_job(img, desc, sc, f, field_err, true, true);
        bool field_supported = a.chroma <= 1 && !a.transform_bypass;
        int field_expect = desc_error ? STATUS_DESC_ERROR : field_supported ? STATUS_OK : STATUS_UNSUPPORTED;
        check(field_st == field_expect, path, s, "read_job status with interlaced decoding " + std::to_string(field_st));
        if (desc_error) {
          ++desc_errors;
          continue;
        }

        // descriptor fields
        check(a.structure == b.structure && a.reference == b.reference && a.cabac == b.cabac &&
                  a.transform_8x8_mode == b.transform_8x8_mode && a.constrained_intra_pred == b.constrained_intra_pred &&
                  a.chroma == b.chroma && a.weighted_pred == b.weighted_pred &&
                  a.weighted_bipred_idc == b.weighted_bipred_idc && a.direct_8x8_inference == b.direct_8x8_inference &&
                  a.conceal_ref_valid == b.conceal_ref_valid && a.target_dpb == b.target_dpb &&
                  (!a.conceal_ref_valid || a.conceal_ref_dpb == b.conceal_ref_dpb) &&
                  a.transform_bypass == b.transform_bypass,
              path, s, "D_CTRL");
        check(a.width_mbs == b.width_mbs && a.height_mbs == b.height_mbs && a.pic_mbs == b.pic_mbs, path, s, "D_SIZE");
        check(a.crop_x == b.crop_x && a.crop_y == b.crop_y && a.crop_width == b.crop_width &&
                  a.crop_height == b.crop_height,
              path, s, "crop");
        check(a.cb_qp_offset == b.cb_qp_offset && a.cr_qp_offset == b.cr_qp_offset, path, s, "qp offsets");
        check(a.poc == b.poc, path, s, "D_POC");
        if (a.interlaced && !a.field())
          check(a.poc_top == b.poc_top && a.poc_bottom == b.poc_bottom, path, s, "field order counts of a frame");
        check(a.bs_addr == b.bs_addr && a.bs_len == b.bs_len, path, s, "D_BS");

        // D_BS runs from the first slice NAL unit to the end of the last
        bool inside = a.bs_addr == a.slices.front().nal_addr && a.bs_addr + a.bs_len == a.slices.back().end_addr;
        for (const JobSlice& x : a.slices)
          inside = inside && x.nal_addr >= a.bs_addr && x.data_addr >= a.bs_addr && x.end_addr <= a.bs_addr + a.bs_len;
        check(inside, path, s, "slice NAL units inside D_BS");

        check(!memcmp(a.scaling4x4, b.scaling4x4, sizeof a.scaling4x4) &&
                  !memcmp(a.scaling8x8, b.scaling8x8, sizeof a.scaling8x8),
              path, s, "scaling table");

        // slice entries and reference tables
        check(a.slices.size() == b.slices.size(), path, s, "slice count");
        for (size_t k = 0; k < a.slices.size() && k < b.slices.size(); ++k) {
          const JobSlice& x = a.slices[k];
          const JobSlice& y = b.slices[k];
          if (x.data_zeros_before) ++zeros_cases;
          std::string w = "slice " + std::to_string(k) + " ";
          check(x.data_addr == y.data_addr && x.data_bit == y.data_bit && x.end_addr == y.end_addr &&
                    x.first_mb == y.first_mb,
                path, s, w + "addresses");
          check(x.slice_type == y.slice_type && x.slice_qp == y.slice_qp && x.cabac_init_idc == y.cabac_init_idc &&
                    x.direct_spatial == y.direct_spatial && x.deblock_idc == y.deblock_idc &&
                    x.alpha_offset_div2 == y.alpha_offset_div2 && x.beta_offset_div2 == y.beta_offset_div2,
                path, s, w + "E_SLICE");
          if (x.slice_type == SLICE_I) continue;
          check(x.num_ref_l0_minus1 == y.num_ref_l0_minus1 &&
                    (x.slice_type != SLICE_B || x.num_ref_l1_minus1 == y.num_ref_l1_minus1),
                path, s, w + "num_ref_idx");
          int nl = x.slice_type == SLICE_B ? 2 : 1;
          for (int l = 0; l < nl; ++l) {
            int cnt = (l ? x.num_ref_l1_minus1 : x.num_ref_l0_minus1) + 1;
            for (int i = 0; i < cnt; ++i) {
              const RefEntry& p = x.ref_list[l][i];
              const RefEntry& q = y.ref_list[l][i];
              bool ok = p.valid == q.valid &&
                        (!p.valid || (p.dpb == q.dpb && p.parity == q.parity && p.long_term == q.long_term && p.poc == q.poc));
              if (a.interlaced && p.parity == 0)
                ok = ok && p.poc_top == q.poc_top && p.poc_bottom == q.poc_bottom;
              check(ok, path, s, w + "RefPicList" + std::to_string(l) + "[" + std::to_string(i) + "]");
              check(p.valid, path, s, w + "RefPicList" + std::to_string(l) + "[" + std::to_string(i) + "] is empty");
            }
            if (x.explicit_weights) {
              bool ok = x.luma_log2_weight_denom == y.luma_log2_weight_denom &&
                        x.chroma_log2_weight_denom == y.chroma_log2_weight_denom;
              for (int i = 0; i < cnt; ++i) {
                const WeightEntry& p = x.weights[l][i];
                const WeightEntry& q = y.weights[l][i];
                ok = ok && p.luma_weight == q.luma_weight && p.luma_offset == q.luma_offset &&
                     p.chroma_weight[0] == q.chroma_weight[0] && p.chroma_offset[0] == q.chroma_offset[0] &&
                     p.chroma_weight[1] == q.chroma_weight[1] && p.chroma_offset[1] == q.chroma_offset[1];
              }
              check(ok, path, s, w + "weights");
            }
          }

          // co-located map
          uint64_t rt = x.ref_table;
          bool ok = true;
          for (int kk = 0; kk < 64; ++kk) {
            int expect = 255;
            for (int i = 0; i <= x.num_ref_l0_minus1; ++i) {
              const RefEntry& e = x.ref_list[0][i];
              if (e.valid && 2 * e.dpb + (e.parity == 2) == kk) {
                expect = i;
                break;
              }
            }
            if (img.read8(rt + 1600 + kk) != expect) ok = false;
          }
          check(ok, path, s, w + "co-located map");
        }

        // descriptor bytes round trip
        std::vector<uint8_t> d1 = descriptor_bytes(a), d2;
        b.bs_addr = a.bs_addr;
        b.slice_list_addr = a.slice_list_addr;
        b.scaling_addr = a.scaling_addr;
        b.seq = a.seq;
        b.interlaced = a.interlaced;
        d2 = descriptor_bytes(b);
        check(d1 == d2, path, s, "descriptor bytes");
      }
    };
    for (auto& nl : nals) {
      drv.push_nal(mem, nl);
      run();
    }
    drv.flush();
    run();
  }

  // motion store layout of one macroblock
  MbMotion m;
  m.intra = false;
  for (int l = 0; l < 2; ++l)
    for (int b = 0; b < 16; ++b)
      for (int c = 0; c < 2; ++c) m.mv[l][b][c] = (int16_t)(1000 * l - 37 * b + c - 300);
  for (int q = 0; q < 4; ++q) {
    m.ref[0][q] = (uint8_t)(0x80 | (q + 3));
    m.ref_idx[0][q] = (int8_t)(q == 2 ? -1 : 3 * q);
    m.ref_idx[1][q] = (int8_t)(q == 0 ? 15 : -1);
  }
  uint8_t bytes[148];
  memset(bytes, 0xa5, sizeof bytes);
  motion_store_bytes(m, bytes);
  bool layout = bytes[136] == 0 && bytes[137] == 0 && bytes[138] == 0 && bytes[139] == 0;
  for (int l = 0; l < 2; ++l)
    for (int b = 0; b < 16; ++b)
      for (int c = 0; c < 2; ++c) {
        int off = 64 * l + 4 * b + 2 * c;
        layout = layout && (int16_t)(bytes[off] | (bytes[off + 1] << 8)) == m.mv[l][b][c];
      }
  for (int q = 0; q < 4; ++q) {
    layout = layout && bytes[128 + q] == m.ref[0][q] && bytes[132 + q] == 0;
    layout = layout && bytes[140 + q] == (q == 2 ? 255 : 3 * q) && bytes[144 + q] == (q == 0 ? 15 : 255);
  }
  check(layout, "motion store", 0, "bytes of one macroblock");

  // byte 136 of a field picture's entry, inter and intra, and of an MBAFF field macroblock
  m.field = m.field_pic = true;
  motion_store_bytes(m, bytes);
  bool flags = bytes[136] == 6;
  m.intra = true;
  motion_store_bytes(m, bytes);
  flags = flags && bytes[136] == 7;
  m.field_pic = false;
  motion_store_bytes(m, bytes);
  flags = flags && bytes[136] == 3;
  check(flags, "motion store", 0, "byte 136 flags");

  fprintf(stderr, "slices starting after zero bytes: %d, pictures with DESC_ERROR: %d\n", zeros_cases, desc_errors);
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
