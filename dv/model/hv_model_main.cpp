#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "hv_descriptor.h"
#include "hv_driver.h"
#include "hv_model.h"

using namespace hv;

// Rows that the picture must not write hold this value before the call.
static const uint8_t kMarker = 0xa5;

// Checks the NV12 output and the tiled DPB buffer that hw_decode_picture
// wrote for one picture against the model's DPB frame. Returns the first
// difference, or an empty string.
static std::string check_hw_view(const PictureJob& job, const Frame& f, const MemImage& view, uint64_t nv12_luma,
                                 uint64_t nv12_chroma, uint64_t tiled) {
  char b[160];
  int parity = job.field() ? job.structure : 0;
  auto written = [&](int frame_row) { return parity == 0 || (frame_row & 1) == parity - 1; };
  for (int y = 0; y < job.crop_height; ++y)
    for (int x = 0; x < job.crop_width; ++x) {
      int r = job.crop_y + y;
      int want = written(r) ? f.y[r * f.width + job.crop_x + x] : kMarker;
      if (view.read8(nv12_luma + (uint64_t)y * job.out_pitch + x) != want) {
        snprintf(b, sizeof b, "NV12 luma (%d,%d)", x, y);
        return b;
      }
    }
  for (int y = 0; y < (job.crop_height + 1) / 2; ++y)
    for (int x = 0; x < (job.crop_width + 1) / 2; ++x) {
      int r = job.crop_y / 2 + y;
      for (int c = 0; c < 2; ++c) {
        int want = written(r) ? (c ? f.cr : f.cb)[r * f.cwidth + job.crop_x / 2 + x] : kMarker;
        if (view.read8(nv12_chroma + (uint64_t)y * job.out_pitch + 2 * x + c) != want) {
          snprintf(b, sizeof b, "NV12 chroma (%d,%d)", x, y);
          return b;
        }
      }
    }
  if (!job.reference) return "";

  // field-separated rows, luma slot k below 8 holds frame row 2k and from 8 on row 2(k-8)+1
  const uint64_t n = (uint64_t)job.width_mbs * job.height_mbs;
  for (int my = 0; my < job.height_mbs; ++my)
    for (int mx = 0; mx < job.width_mbs; ++mx) {
      uint64_t m = (uint64_t)my * job.width_mbs + mx;
      for (int k = 0; k < 16; ++k) {
        int row = job.interlaced ? (k < 8 ? 2 * k : 2 * (k - 8) + 1) : k;
        for (int x = 0; x < 16; ++x) {
          int want = written(row) ? f.y[(my * 16 + row) * f.width + mx * 16 + x] : kMarker;
          if (view.read8(tiled + 256 * m + 16 * k + x) != want) {
            snprintf(b, sizeof b, "tiled luma of macroblock %llu, slot %d", (unsigned long long)m, k);
            return b;
          }
        }
      }
      for (int k = 0; k < 8; ++k) {
        int row = job.interlaced ? (k < 4 ? 2 * k : 2 * (k - 4) + 1) : k;
        for (int x = 0; x < 16; ++x) {
          const std::vector<uint8_t>& plane = x & 1 ? f.cr : f.cb;
          int want = written(row) ? plane[(my * 8 + row) * f.cwidth + mx * 8 + x / 2] : kMarker;
          if (view.read8(tiled + 256 * n + 128 * m + 16 * k + x) != want) {
            snprintf(b, sizeof b, "tiled chroma of macroblock %llu, slot %d", (unsigned long long)m, k);
            return b;
          }
        }
      }
    }
  return "";
}

static bool read_file(const char* path, std::vector<uint8_t>& out) {
  FILE* f = fopen(path, "rb");
  if (!f) return false;
  uint8_t buf[65536];
  size_t n;
  while ((n = fread(buf, 1, sizeof buf, f)) > 0) out.insert(out.end(), buf, buf + n);
  fclose(f);
  return true;
}

int main(int argc, char** argv) {
  bool verbose = false, jobs = false, direct = false, hw_view = false;
  const char* mb_dump = nullptr;
  const char* mb_data = nullptr;
  std::vector<const char*> pos;
  for (int i = 1; i < argc; ++i) {
    if (!strcmp(argv[i], "-v"))
      verbose = true;
    else if (!strcmp(argv[i], "-j"))
      jobs = true;
    else if (!strcmp(argv[i], "--direct"))
      direct = true;
    else if (!strcmp(argv[i], "--hw-view"))
      hw_view = true;
    else if (!strcmp(argv[i], "--mb-dump") && i + 1 < argc)
      mb_dump = argv[++i];
    else if (!strcmp(argv[i], "--mb-data") && i + 1 < argc)
      mb_data = argv[++i];
    else
      pos.push_back(argv[i]);
  }
  if (pos.size() != 2) {
    fprintf(stderr, "usage: hv_model [-v] [-j] [--direct] [--hw-view] [--mb-dump file] [--mb-data file] in.264 out.yuv\n");
    return 2;
  }
  std::vector<uint8_t> data;
  if (!read_file(pos[0], data)) {
    fprintf(stderr, "cannot read %s\n", pos[0]);
    return 1;
  }
  FILE* out = fopen(pos[1], "wb");
  if (!out) {
    fprintf(stderr, "cannot write %s\n", pos[1]);
    return 1;
  }
  const uint64_t base = 0x10000;
  SpanMem mem(data.data(), data.size(), base);
  std::vector<NalUnit> nals = split_annexb(data.data(), data.size(), base);
  H264Driver drv;
  H264Model model;
  model.options.inter_slices = true;
  model.options.hw_cabac = true;
  model.options.hw_interlaced = true;
  FILE* dump = nullptr;
  if (mb_dump) {
    dump = fopen(mb_dump, "w");
    if (!dump) {
      fprintf(stderr, "cannot write %s\n", mb_dump);
      return 1;
    }
    model.on_mb = [&](const MbRecord& m) { fprintf(dump, "%s\n", format_mb(m).c_str()); };
  }
  // residuals and unfiltered samples of every macroblock, for unit testbenches
  FILE* data_out = nullptr;
  if (mb_data) {
    data_out = fopen(mb_data, "w");
    if (!data_out) {
      fprintf(stderr, "cannot write %s\n", mb_data);
      return 1;
    }
    auto user_on_mb = model.on_mb;
    model.on_mb = [&, user_on_mb](const MbRecord& m) {
      if (user_on_mb) user_on_mb(m);
      fprintf(data_out, "mb %d %d %d %d %d %d %d %d %d %d %x", m.addr, m.mb_x, m.mb_y, m.slice_num,
              m.concealed ? MB_CONCEAL : m.kind, m.field ? 1 : 0, m.transform_8x8 ? 1 : 0, m.i16_mode, m.chroma_mode,
              m.decoded ? 1 : 0, m.res_sent);
      for (int i = 0; i < 16; ++i) fprintf(data_out, " %d", m.intra_modes[i]);
      fprintf(data_out, " %d %d %d %d %x", m.cbp, m.total_luma_dc, m.total_cdc[0], m.total_cdc[1], m.luma_nz);
      for (int i = 0; i < 16; ++i) fprintf(data_out, " %d", m.total_luma[i]);
      for (int c = 0; c < 2; ++c)
        for (int i = 0; i < 4; ++i) fprintf(data_out, " %d", m.total_cac[c][i]);
      for (int b = 0; b < NUM_PIX_BLKS; ++b)
        for (int k = 0; k < 16; ++k) fprintf(data_out, " %d", m.res[b][k]);
      for (int b = 0; b < NUM_PIX_BLKS; ++b)
        for (int k = 0; k < 16; ++k) fprintf(data_out, " %d", m.pix[b][k]);
      fprintf(data_out, "\n");
    };
  }
  int pictures = 0, frames_out = 0, concealed = 0, errors = 0;
  size_t log_seen = 0;
  auto process = [&]() {
    while (!drv.events.empty()) {
      DriverEvent ev = drv.events.front();
      drv.events.pop_front();
      if (ev.kind == DriverEvent::DECODE) {
        if (jobs) fprintf(stderr, "%s\n", describe_job(ev.job).c_str());
        if (dump) fprintf(dump, "picture %u\n", ev.job.seq);
        if (data_out)
          fprintf(data_out, "picture %u %d %d %d %d %d %d\n", ev.job.seq, ev.job.width_mbs, ev.job.pic_mbs,
                  ev.job.structure, ev.job.constrained_intra_pred ? 1 : 0, ev.job.chroma, ev.job.cabac ? 1 : 0);
        ++pictures;
        PictureResult r;
        Completion c;
        bool use_direct = direct;

        // Serialise the job and decode it from memory as the hardware does.
        // A picture the hardware rejects is then decoded from the job.
        if (!use_direct) {
          MemImage tables;
          const uint64_t desc_addr = 0x8000000000ull - 0x1000000ull;  // top of the 40-bit space
          const uint64_t nv12_luma = 0x100000000ull, nv12_chroma = 0x200000000ull, tiled = 0x300000000ull;
          if (hw_view) {
            ev.job.out_luma = nv12_luma;
            ev.job.out_chroma = nv12_chroma;
            ev.job.out_pitch = (uint32_t)((ev.job.crop_width + 15) & ~15);
          }
          uint64_t end = serialise_job(ev.job, tables, desc_addr, desc_addr + DESC_BYTES);
          LayeredMem lm(mem, tables, desc_addr, end);
          StreamConfig sc;
          sc.interlaced = ev.job.interlaced;
          MemImage view;
          OutputConfig oc;
          if (hw_view) {
            sc.out_fmt = 1;
            sc.width_mbs = ev.job.width_mbs;
            sc.height_mbs = ev.job.height_mbs;
            oc.write_dpb = true;
            oc.dpb_base[ev.job.target_dpb] = tiled;
            std::vector<uint8_t> fill(dpb_buffer_bytes(sc.width_mbs, sc.height_mbs), kMarker);
            view.write(tiled, fill.data(), fill.size());
            fill.assign((size_t)ev.job.out_pitch * ev.job.crop_height, kMarker);
            view.write(nv12_luma, fill.data(), fill.size());
            view.write(nv12_chroma, fill.data(), fill.size() / 2 + ev.job.out_pitch);
          }
          c = hw_decode_picture(model, lm, desc_addr, sc, hw_view ? &view : nullptr, hw_view ? &oc : nullptr);
          if (hw_view && (c.status == STATUS_OK || c.status == STATUS_CONCEALED)) {
            std::string diff = check_hw_view(ev.job, model.dpb(ev.job.target_dpb), view, nv12_luma, nv12_chroma, tiled);
            if (!diff.empty()) {
              fprintf(stderr, "picture %u: hardware view differs at %s\n", ev.job.seq, diff.c_str());
              ++errors;
            }
          }
          if (c.status == STATUS_UNSUPPORTED || c.status == STATUS_DESC_ERROR) {
            if (c.status == STATUS_DESC_ERROR || c.concealed == 0) {
              fprintf(stderr, "picture %u: hardware status %d (%s), decoding the job directly\n", ev.job.seq, c.status,
                      c.errors.empty() ? "" : c.errors[0].c_str());
              use_direct = true;
            }
          }
          r.mbs = c.mbs;
          r.concealed = c.concealed;
          r.errors = c.errors;
          r.parse_error = c.status != STATUS_OK;
        }
        if (use_direct) r = model.decode_picture(ev.job, mem);

        concealed += r.concealed;
        if (r.parse_error) ++errors;
        if (verbose || r.concealed)
          fprintf(stderr, "picture %u: %d mbs, %d concealed%s\n", ev.job.seq, r.mbs, r.concealed,
                  r.parse_error ? ", error" : "");
        for (auto& e : r.errors) fprintf(stderr, "  %s\n", e.c_str());
      } else {
        // cropped yuv420p, chroma 128 for monochrome
        const OutputPicture& o = ev.out;
        const bool one_field = o.fields_missing[0] || o.fields_missing[1];
        if (verbose)
          fprintf(stderr, "output dpb %d poc %d%s\n", o.dpb, o.poc, one_field ? ", one field, not written" : "");

        // ffmpeg writes no frame for an unpaired field, so the model writes none either
        if (one_field) continue;
        const Frame& f = model.dpb(o.dpb);
        for (int y = 0; y < o.crop_height; ++y) fwrite(&f.y[(o.crop_y + y) * f.width + o.crop_x], 1, o.crop_width, out);
        for (int c = 0; c < 2; ++c) {
          const std::vector<uint8_t>& p = c ? f.cr : f.cb;
          for (int y = 0; y < o.crop_height / 2; ++y)
            fwrite(&p[(o.crop_y / 2 + y) * f.cwidth + o.crop_x / 2], 1, o.crop_width / 2, out);
        }
        ++frames_out;
      }
    }
    while (log_seen < drv.log.size()) fprintf(stderr, "driver: %s\n", drv.log[log_seen++].c_str());
  };

  for (const NalUnit& n : nals) {
    drv.push_nal(mem, n);
    process();
  }
  drv.flush();
  process();
  fclose(out);
  if (dump) fclose(dump);
  if (data_out) fclose(data_out);
  if (verbose)
    fprintf(stderr, "%d pictures decoded, %d frames written, %d macroblocks concealed, %d pictures with errors\n",
            pictures, frames_out, concealed, errors);
  return 0;
}
