#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <set>
#include <string>
#include <vector>

#include "hv_descriptor.h"
#include "hv_mpeg2.h"

namespace {

const uint64_t kStreamBase = 0x10000000;
const uint64_t kDescBase = 0x01000000;
const uint64_t kTableBase = 0x01001000;
const uint64_t kOutBase = 0x40000000;

bool read_file(const char* path, std::vector<uint8_t>& out) {
  FILE* f = fopen(path, "rb");
  if (!f) return false;
  uint8_t buf[65536];
  size_t n;
  while ((n = fread(buf, 1, sizeof buf, f)) > 0) out.insert(out.end(), buf, buf + n);
  fclose(f);
  return true;
}

// the crop window of a frame as yuv420p
std::vector<uint8_t> crop_frame(const hv::Frame& f, int width, int height) {
  const int cw = (width + 1) / 2, ch = (height + 1) / 2;
  std::vector<uint8_t> out;
  out.reserve(static_cast<size_t>(width) * height + 2 * cw * ch);
  for (int y = 0; y < height; ++y) out.insert(out.end(), &f.y[y * f.width], &f.y[y * f.width] + width);
  for (int y = 0; y < ch; ++y) out.insert(out.end(), &f.cb[y * f.cwidth], &f.cb[y * f.cwidth] + cw);
  for (int y = 0; y < ch; ++y) out.insert(out.end(), &f.cr[y * f.cwidth], &f.cr[y * f.cwidth] + cw);
  return out;
}

// the crop window of an NV12 output as yuv420p
std::vector<uint8_t> read_nv12(const hv::MemImage& mem, uint64_t luma, uint32_t pitch, int width, int height) {
  const int cw = (width + 1) / 2, ch = (height + 1) / 2;
  const uint64_t chroma = luma + static_cast<uint64_t>(pitch) * height;
  std::vector<uint8_t> out;
  out.reserve(static_cast<size_t>(width) * height + 2 * cw * ch);
  for (int y = 0; y < height; ++y)
    for (int x = 0; x < width; ++x) out.push_back(mem.read8(luma + static_cast<uint64_t>(y) * pitch + x));
  for (int c = 0; c < 2; ++c)
    for (int y = 0; y < ch; ++y)
      for (int x = 0; x < cw; ++x) out.push_back(mem.read8(chroma + static_cast<uint64_t>(y) * pitch + 2 * x + c));
  return out;
}

double psnr(const uint8_t* a, const uint8_t* b, size_t n) {
  double sse = 0;
  for (size_t k = 0; k < n; ++k) {
    const double d = static_cast<double>(a[k]) - b[k];
    sse += d * d;
  }
  if (sse == 0) return INFINITY;
  return 10.0 * std::log10(255.0 * 255.0 * n / sse);
}

void usage() {
  fprintf(stderr,
          "usage: hv_mpeg2 STREAM.m2v [--out OUT.yuv] [--compare REF.yuv --min-psnr DB] [--descriptors]\n"
          "                [--allow-errors] [--dump-mbs PICTURE] [--quiet]\n"
          "                [--expect-row FRAME ROW gray|left|REF_FRAME]... [--row-floor DB]\n");
}

}  // namespace

int main(int argc, char** argv) {
  const char* input = nullptr;
  const char* out_path = nullptr;
  const char* ref_path = nullptr;
  double min_psnr = -1;
  bool descriptors = false, allow_errors = false, quiet = false;
  int dump_picture = -1;
  // output frame, macroblock row and what it must hold: gray, or a frame of the reference
  struct RowExpectation {
    int frame;
    int row;
    int reference_frame;  // -1 for gray
    bool left = false;    // concealed macroblocks by the DC rule from the reference's left neighbour
  };
  std::vector<RowExpectation> expect_rows;
  double row_floor = -1;
  for (int i = 1; i < argc; ++i) {
    const std::string a = argv[i];
    if (a == "--out" && i + 1 < argc) {
      out_path = argv[++i];
    } else if (a == "--compare" && i + 1 < argc) {
      ref_path = argv[++i];
    } else if (a == "--min-psnr" && i + 1 < argc) {
      min_psnr = atof(argv[++i]);
    } else if (a == "--descriptors") {
      descriptors = true;
    } else if (a == "--allow-errors") {
      allow_errors = true;
    } else if (a == "--dump-mbs" && i + 1 < argc) {
      dump_picture = atoi(argv[++i]);
    } else if (a == "--expect-row" && i + 3 < argc) {
      RowExpectation e;
      e.frame = atoi(argv[++i]);
      e.row = atoi(argv[++i]);
      const std::string source = argv[++i];
      e.left = source == "left";
      e.reference_frame = source == "gray" ? -1 : e.left ? e.frame : atoi(source.c_str());
      expect_rows.push_back(e);
    } else if (a == "--row-floor" && i + 1 < argc) {
      row_floor = atof(argv[++i]);
    } else if (a == "--quiet") {
      quiet = true;
    } else if (a[0] != '-' && !input) {
      input = argv[i];
    } else {
      usage();
      return 2;
    }
  }
  if (!input || (ref_path && min_psnr < 0) || (!expect_rows.empty() && (!ref_path || row_floor < 0))) {
    usage();
    return 2;
  }

  std::vector<uint8_t> stream;
  if (!read_file(input, stream)) {
    fprintf(stderr, "hv_mpeg2: cannot read %s\n", input);
    return 2;
  }
  std::vector<uint8_t> reference;
  if (ref_path && !read_file(ref_path, reference)) {
    fprintf(stderr, "hv_mpeg2: cannot read %s\n", ref_path);
    return 2;
  }

  hv::mpeg2::Driver driver;
  std::string error;
  if (!driver.parse(stream.data(), stream.size(), kStreamBase, error)) {
    fprintf(stderr, "hv_mpeg2: %s: %s\n", input, error.c_str());
    return 1;
  }
  const int width = driver.sequence.horizontal_size, height = driver.sequence.vertical_size;
  const size_t frame_bytes = static_cast<size_t>(width) * height + 2 * static_cast<size_t>((width + 1) / 2) * ((height + 1) / 2);
  if (!quiet)
    printf("sequence %dx%d, %s, %zu pictures\n", width, height,
           driver.sequence.progressive_sequence ? "progressive" : "interlaced", driver.jobs.size());

  hv::MemImage mem;
  mem.write(kStreamBase, stream);
  hv::StreamConfig config;
  config.std = 1;
  config.interlaced = !driver.sequence.progressive_sequence;
  config.width_mbs = driver.sequence.width_mbs();
  config.height_mbs = driver.sequence.height_mbs();

  FILE* out = out_path ? fopen(out_path, "wb") : nullptr;
  if (out_path && !out) {
    fprintf(stderr, "hv_mpeg2: cannot write %s\n", out_path);
    return 2;
  }

  // what the stream exercised, for the clip lists to check
  std::set<std::string> features;
  features.insert(driver.sequence.progressive_sequence ? "progressive" : "interlaced");
  if (memcmp(driver.sequence.intra_matrix, hv::mpeg2::kDefaultIntraMatrix, 64)) features.insert("intra_matrix");
  for (int k = 0; k < 64; ++k)
    if (driver.sequence.non_intra_matrix[k] != 16) features.insert("non_intra_matrix");
  if (driver.sequence.height_mbs() * 16 > 2800) features.insert("vertical_extension");
  for (const auto& h : driver.headers) {
    features.insert(std::string("dc") + std::to_string(8 + h.intra_dc_precision));
    features.insert(h.picture_coding_type == hv::mpeg2::CODING_I   ? "i_pictures"
                    : h.picture_coding_type == hv::mpeg2::CODING_P ? "p_pictures"
                                                                   : "b_pictures");
    if (h.intra_vlc_format) features.insert("intra_vlc");
    if (h.alternate_scan) features.insert("alternate_scan");
    if (h.q_scale_type) features.insert("q_scale_type");
    if (h.concealment_motion_vectors) features.insert("concealment_vectors");
    if (h.picture_structure != hv::mpeg2::CODED_FRAME) features.insert("field_pictures");
    if (!driver.sequence.progressive_sequence && h.picture_structure == hv::mpeg2::CODED_FRAME)
      features.insert(h.top_field_first ? "top_field_first" : "bottom_field_first");
  }

  hv::mpeg2::Model model;
  hv::MemImage output;
  // concealed macroblocks of the frame picture in each DPB frame, empty for field pictures
  std::vector<uint8_t> concealed_by_dpb[17];
  const uint32_t nv12_pitch = (width + 15) & ~15u;
  const uint64_t nv12_bytes = (static_cast<uint64_t>(nv12_pitch) * (height + (height + 1) / 2) + 4095) & ~4095ull;
  config.out_fmt = 1;
  int failures = 0, frames = 0, total_concealed = 0;
  double worst = INFINITY;
  auto emit = [&](int dpb) {
    if (dpb < 0) return;
    const std::vector<uint8_t> picture =
        descriptors ? read_nv12(output, kOutBase + static_cast<uint64_t>(dpb) * nv12_bytes, nv12_pitch, width, height)
                    : crop_frame(model.dpb(dpb), width, height);
    if (out) fwrite(picture.data(), 1, picture.size(), out);
    if (ref_path) {
      const size_t at = static_cast<size_t>(frames) * frame_bytes;
      if (at + frame_bytes > reference.size()) {
        printf("frame %d: not in the reference\n", frames);
        failures++;
      } else {
        const size_t luma = static_cast<size_t>(width) * height, chroma = (frame_bytes - luma) / 2;
        const double y = psnr(picture.data(), &reference[at], luma);
        const double cb = psnr(picture.data() + luma, &reference[at + luma], chroma);
        const double cr = psnr(picture.data() + luma + chroma, &reference[at + luma + chroma], chroma);
        const double low = std::min(y, std::min(cb, cr));
        worst = std::min(worst, low);
        if (!quiet) printf("frame %d psnr y %.2f cb %.2f cr %.2f\n", frames, y, cb, cr);
        if (low < min_psnr) {
          printf("frame %d: %.2f dB is below %.2f dB\n", frames, low, min_psnr);
          failures++;
        }
      }
    }
    for (const auto& e : expect_rows) {
      if (e.frame != frames) continue;
      const int y0 = 16 * e.row, rows = std::min(16, height - y0);
      const size_t luma = static_cast<size_t>(width) * height;
      if (rows <= 0 || (e.reference_frame >= 0 && (static_cast<size_t>(e.reference_frame) + 1) * frame_bytes > reference.size())) {
        printf("frame %d row %d: no such row or reference frame\n", frames, e.row);
        failures++;
        continue;
      }
      std::vector<uint8_t> got, want;

      // the reference's row with its concealed macroblocks replaced by the DC rule from the left
      std::vector<uint8_t> expected;
      if (e.left) {
        expected.assign(reference.begin() + e.reference_frame * frame_bytes,
                        reference.begin() + (e.reference_frame + 1) * frame_bytes);
        const int cw = (width + 1) / 2, ch = (height + 1) / 2;
        const std::vector<uint8_t>& concealed = concealed_by_dpb[dpb];
        for (int mb_x = 0; mb_x < width / 16; ++mb_x) {
          if (concealed.empty() || !concealed[e.row * (width / 16) + mb_x]) continue;
          int sum = 0;
          for (int y = 0; y < 16; ++y) sum += mb_x ? expected[(y0 + y) * width + 16 * mb_x - 1] : 128;
          for (int y = 0; y < 16; ++y) memset(&expected[(y0 + y) * width + 16 * mb_x], (sum + 8) >> 4, 16);
          for (int plane = 0; plane < 2; ++plane)
            for (int half = 0; half < 2; ++half) {
              uint8_t* base = &expected[luma + plane * static_cast<size_t>(cw) * ch];
              int part = 0;
              for (int y = 0; y < 4; ++y) part += mb_x ? base[(y0 / 2 + 4 * half + y) * cw + 8 * mb_x - 1] : 128;
              for (int y = 0; y < 4; ++y) memset(&base[(y0 / 2 + 4 * half + y) * cw + 8 * mb_x], (part + 2) >> 2, 8);
            }
        }
      }
      const uint8_t* source = e.left ? expected.data()
                              : e.reference_frame >= 0 ? &reference[e.reference_frame * frame_bytes] : nullptr;
      for (int y = y0; y < y0 + rows; ++y)
        for (int x = 0; x < width; ++x) {
          got.push_back(picture[y * width + x]);
          want.push_back(source ? source[y * width + x] : 128);
        }
      const int cw = (width + 1) / 2, ch = (height + 1) / 2;
      for (int plane = 0; plane < 2; ++plane)
        for (int y = y0 / 2; y < std::min(ch, (y0 + rows + 1) / 2); ++y)
          for (int x = 0; x < cw; ++x) {
            const size_t at = luma + plane * static_cast<size_t>(cw) * ch + y * cw + x;
            got.push_back(picture[at]);
            want.push_back(source ? source[at] : 128);
          }
      const double value = psnr(got.data(), want.data(), got.size());
      const bool ok = e.reference_frame < 0 ? got == want : value >= row_floor;
      printf("frame %d row %d against %s: %.2f dB%s\n", frames, e.row,
             e.reference_frame < 0 ? "gray"
             : e.left ? "the DC rule on the reference frame"
                      : ("reference frame " + std::to_string(e.reference_frame)).c_str(),
             value, ok ? "" : ", wrong");
      if (!ok) failures++;
    }
    frames++;
  };

  // every macroblock is reported once, in address order
  int next_mb = 0;
  int order_errors = 0;
  model.on_mb = [&](const hv::MbRecord& r) {
    if (r.addr != next_mb) order_errors++;
    next_mb = r.addr + 1;
  };

  for (size_t i = 0; i < driver.jobs.size(); ++i) {
    hv::mpeg2::Job job = driver.jobs[i];
    next_mb = 0;
    order_errors = 0;
    hv::mpeg2::Mpeg2Result result;
    if (descriptors) {
      // as the hardware decodes the descriptor, with NV12 output into the frame's own buffer
      job.out_pitch = nv12_pitch;
      job.out_luma = kOutBase + static_cast<uint64_t>(job.target_dpb) * nv12_bytes;
      job.out_chroma = job.out_luma + static_cast<uint64_t>(nv12_pitch) * height;
      hv::serialise_mpeg2_job(job, mem, kDescBase, kTableBase);
      hv::mpeg2::Job read;
      const hv::Completion c =
          hv::hw_decode_mpeg2_picture(model, mem, kDescBase, config, &output, nullptr, &read);
      if (c.status != hv::STATUS_OK && c.status != hv::STATUS_CONCEALED) {
        printf("picture %zu: completed with status %d: %s\n", i, c.status, c.errors.empty() ? "" : c.errors[0].c_str());
        failures++;
        continue;
      }
      result.mbs = c.mbs;
      result.concealed = c.concealed;
      result.errors = c.errors;
      result.parse_error = c.status == hv::STATUS_CONCEALED;
      result.slices = -1;
      job = read;
    } else {
      result = model.decode_picture(job, mem);
    }
    total_concealed += result.concealed;
    if (!quiet)
      printf("picture %zu type %c structure %d concealed %d%s\n", i, " IPB"[job.picture_coding_type], job.structure,
             result.concealed, result.parse_error ? " errors" : "");
    for (const auto& e : result.errors) printf("  %s\n", e.c_str());
    if ((result.parse_error || result.concealed) && !allow_errors) failures++;
    const auto& records = model.records();
    concealed_by_dpb[job.target_dpb].clear();
    if (!job.field())
      for (const auto& r : records) concealed_by_dpb[job.target_dpb].push_back(r.concealed);
    const int same_parity = job.bottom() ? 1 : 0;
    for (size_t a = 0; a < records.size(); ++a) {
      const bool row_end = (a + 1) % job.width_mbs == 0;
      if (!row_end && records[a + 1].slice_num != records[a].slice_num) features.insert("slices_in_row");
      const bool next_last = a + 1 < records.size() && ((a + 2) % job.width_mbs == 0 || a + 2 >= records.size() ||
                                                        records[a + 2].slice_num != records[a + 1].slice_num);
      if (model.info()[a].skipped && !row_end && next_last && records[a + 1].slice_num == records[a].slice_num)
        features.insert("skip_at_slice_end");
    }
    for (const auto& m : model.info()) {
      if (job.second_field && job.picture_coding_type == hv::mpeg2::CODING_P &&
          !(m.macroblock_type & hv::mpeg2::MBT_INTRA)) {
        if (m.motion_type == hv::mpeg2::MOTION_DUAL_PRIME) features.insert("second_field_dual_prime");
        const int vectors = m.motion_type == hv::mpeg2::MOTION_16X8 ? 2 : 1;
        for (int r = 0; r < vectors; ++r)
          if ((m.macroblock_type & hv::mpeg2::MBT_FORWARD) && m.motion_type != hv::mpeg2::MOTION_DUAL_PRIME &&
              m.field_select[r][0] != same_parity)
            features.insert("second_field_opposite");
      }
      if (job.field() && !job.second_field && job.picture_coding_type == hv::mpeg2::CODING_P &&
          (m.macroblock_type & hv::mpeg2::MBT_FORWARD) && !(m.macroblock_type & hv::mpeg2::MBT_INTRA) &&
          m.motion_type != hv::mpeg2::MOTION_DUAL_PRIME && m.field_select[0][0] != same_parity)
        features.insert("first_field_opposite");
      if (m.skipped) features.insert("skipped");
      if (m.skipped && job.picture_coding_type == hv::mpeg2::CODING_B) features.insert("skipped_b");
      if (m.dct_type) features.insert("field_dct");
      if (m.macroblock_type & hv::mpeg2::MBT_INTRA) continue;
      if (m.motion_type == hv::mpeg2::MOTION_FIELD && !job.field()) features.insert("field_motion");
      if (m.motion_type == hv::mpeg2::MOTION_DUAL_PRIME) features.insert("dual_prime");
      if (m.motion_type == hv::mpeg2::MOTION_16X8 && job.field()) features.insert("motion_16x8");
      if ((m.macroblock_type & hv::mpeg2::MBT_FORWARD) && (m.macroblock_type & hv::mpeg2::MBT_BACKWARD))
        features.insert("bidirectional");
    }
    const hv::Frame& target = model.dpb(job.target_dpb);
    int record_errors = 0;
    for (const auto& r : records) {
      for (int y = 0; y < 16; ++y)
        for (int x = 0; x < 16; ++x) {
          const int row = job.field() ? 2 * (r.mb_y * 16 + y) + job.bottom() : r.mb_y * 16 + y;
          const int block = 4 * ((y >= 8 ? 2 : 0) + (x >= 8 ? 1 : 0)) + ((y & 7) >= 4 ? 2 : 0) + ((x & 7) >= 4 ? 1 : 0);
          if (r.pix[block][(y & 3) * 4 + (x & 3)] != target.y[row * target.width + r.mb_x * 16 + x]) record_errors++;
        }
      for (int y = 0; y < 8; ++y)
        for (int x = 0; x < 8; ++x) {
          const int row = job.field() ? 2 * (r.mb_y * 8 + y) + job.bottom() : r.mb_y * 8 + y;
          const int block = (y >= 4 ? 2 : 0) + (x >= 4 ? 1 : 0), k = (y & 3) * 4 + (x & 3);
          const size_t at = row * target.cwidth + r.mb_x * 8 + x;
          if (r.pix[hv::BLK_CB + block][k] != target.cb[at] || r.pix[hv::BLK_CR + block][k] != target.cr[at]) record_errors++;
        }
    }
    // an intra macroblock predicts zero, so its residual blocks placed by dct_type give its samples
    for (const auto& r : records) {
      if (r.kind != hv::mpeg2::MB_INTRA_DCT) continue;
      const bool field_dct = model.info()[r.addr].dct_type;
      for (int b = 0; b < 6; ++b)
        for (int y = 0; y < 8; ++y)
          for (int x = 0; x < 8; ++x) {
            const int quadrant = (y >= 4 ? 2 : 0) + (x >= 4 ? 1 : 0), k = (y & 3) * 4 + (x & 3);
            const int res = b < 4 ? r.res[4 * b + quadrant][k] : r.res[(b == 4 ? hv::BLK_CB : hv::BLK_CR) + quadrant][k];
            const int value = res < 0 ? 0 : res > 255 ? 255 : res;
            int pix = 0;
            if (b < 4) {
              const int row = field_dct ? 2 * y + (b >> 1) : 8 * (b >> 1) + y, col = 8 * (b & 1) + x;
              pix = r.pix[4 * ((row >= 8 ? 2 : 0) + (col >= 8 ? 1 : 0)) + ((row & 7) >= 4 ? 2 : 0) + ((col & 7) >= 4 ? 1 : 0)]
                         [(row & 3) * 4 + (col & 3)];
            } else {
              pix = r.pix[(b == 4 ? hv::BLK_CB : hv::BLK_CR) + quadrant][k];
            }
            if (pix != value) record_errors++;
          }
    }
    if (order_errors || next_mb != static_cast<int>(records.size())) {
      printf("picture %zu: macroblocks not reported once each in order\n", i);
      failures++;
    }
    if (record_errors) {
      printf("picture %zu: %d record samples differ from the picture or the intra residual\n", i, record_errors);
      failures++;
    }
    if (static_cast<int>(i) == dump_picture)
      for (size_t a = 0; a < model.info().size(); ++a) {
        const hv::mpeg2::MbInfo& m = model.info()[a];
        printf("mb %zu type %02x motion %d dct %d q %d cbp %02x mv %d,%d %d,%d %d,%d %d,%d select %d%d%d%d%s%s\n", a,
               m.macroblock_type, m.motion_type, m.dct_type, m.quantiser_scale_code, m.coded_block_pattern,
               m.vector[0][0][0], m.vector[0][0][1], m.vector[1][0][0], m.vector[1][0][1], m.vector[0][1][0],
               m.vector[0][1][1], m.vector[1][1][0], m.vector[1][1][1], m.field_select[0][0], m.field_select[1][0],
               m.field_select[0][1], m.field_select[1][1], m.skipped ? " skipped" : "", m.concealed ? " concealed" : "");
      }
    emit(driver.jobs[i].output_after);
  }
  emit(driver.final_output);
  if (out) fclose(out);

  std::string list;
  for (const auto& f : features) list += " " + f;
  printf("features:%s\n", list.c_str());
  if (ref_path) {
    const size_t reference_frames = reference.size() / frame_bytes;
    if (reference.size() % frame_bytes || reference_frames != static_cast<size_t>(frames)) {
      printf("frame count %d, reference holds %zu frames%s\n", frames, reference_frames,
             reference.size() % frame_bytes ? " and a partial one" : "");
      failures++;
    }
    printf("%s: %d frames, %d concealed macroblocks, minimum psnr %.2f dB\n", input, frames, total_concealed, worst);
  }
  return failures ? 1 : 0;
}
