#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "hv_jpeg_decode.h"

using namespace hv;

namespace {

struct Options {
  std::string file;
  std::string yuv;    // ffmpeg's rawvideo at the picture's own pixel format
  std::string pnm;    // djpeg's PGM or PPM of a single picture
  std::string clean;  // the undamaged picture of a corrupted one
  std::string out;
  double min_psnr = 45.0;
  long mcus = -1;
  long concealed_min = -1, concealed_max = -1;
  long damaged_first = -1, damaged_last = -1;  // restart intervals the damage may reach
  std::string status;
  bool verbose = false;
};

[[noreturn]] void usage(const char* why) {
  fprintf(stderr,
          "error: %s\n"
          "usage: hv_jpeg_model FILE [--yuv REF] [--pnm REF] [--min-psnr DB] [--mcus N] [--concealed MIN[:MAX]]\n"
          "                     [--status ok|concealed] [--clean FILE --damaged FIRST[:LAST]] [--out YUV] [--verbose]\n",
          why);
  exit(2);
}

bool read_file(const std::string& path, std::vector<uint8_t>& out) {
  FILE* f = fopen(path.c_str(), "rb");
  if (!f) return false;
  uint8_t buf[65536];
  size_t n;
  while ((n = fread(buf, 1, sizeof buf, f)) > 0) out.insert(out.end(), buf, buf + n);
  fclose(f);
  return true;
}

void range(const std::string& text, long& lo, long& hi) {
  size_t colon = text.find(':');
  lo = strtol(text.c_str(), nullptr, 0);
  hi = colon == std::string::npos ? lo : strtol(text.c_str() + colon + 1, nullptr, 0);
}

double psnr(const uint8_t* a, const uint8_t* b, size_t n) {
  double sum = 0;
  for (size_t i = 0; i < n; ++i) {
    double d = static_cast<double>(a[i]) - b[i];
    sum += d * d;
  }
  if (sum == 0) return 99.0;
  return 10.0 * std::log10(255.0 * 255.0 * n / sum);
}

// decodes every picture of a file through its descriptor in a memory image
struct Decoded {
  jpeg::JpegJob job;
  jpeg::DecodedPicture picture;
  Completion completion;
};

// cut_first, when not zero, ends the first picture's data that many bytes after its data address
bool decode_file(const std::string& path, std::vector<Decoded>& out, std::string& error, size_t cut_first = 0) {
  std::vector<uint8_t> file;
  if (!read_file(path, file)) {
    error = "cannot read " + path;
    return false;
  }
  std::vector<jpeg::FilePicture> pictures;
  if (!jpeg::split_pictures(file, pictures, error)) return false;
  const uint64_t kFileBase = 0x100000, kDesc = 0x1000, kArea = 0x2000;
  MemImage mem;
  mem.write(kFileBase, file);
  uint64_t outputs = (kFileBase + file.size() + 0xFFFF) & ~0xFFFFull;
  for (size_t p = 0; p < pictures.size(); ++p) {
    Decoded d;
    if (!jpeg::job_from_headers(file, pictures[p], d.job, error)) {
      error = "picture " + std::to_string(p) + ": " + error;
      return false;
    }
    d.job.data_addr = kFileBase + pictures[p].data;
    d.job.end_addr = kFileBase + (p == 0 && cut_first ? pictures[p].data + cut_first : pictures[p].end);
    d.job.out_pitch = static_cast<uint32_t>((std::max(d.job.width, d.job.chroma_row_bytes()) + 15) & ~15);
    d.job.out_luma = outputs;
    d.job.out_chroma = outputs + static_cast<uint64_t>(d.job.out_pitch) * d.job.height;
    jpeg::serialise_job(d.job, mem, kDesc, kArea);
    StreamConfig sc;
    sc.std = 3;
    sc.out_fmt = 1;
    sc.n_dpb = 0;
    sc.width_mbs = d.job.width_mbs;
    sc.height_mbs = d.job.height_mbs;
    jpeg::JpegJob read_back;
    d.completion = jpeg::hw_decode(mem, kDesc, sc, &d.picture, &read_back);
    if (d.completion.status == STATUS_DESC_ERROR) {
      error = "picture " + std::to_string(p) + ": DESC_ERROR, " + d.completion.errors.front();
      return false;
    }
    out.push_back(std::move(d));
  }
  return true;
}

// djpeg's PGM or PPM: the model's planes with chroma repeated over its sampling
// (djpeg -nosmooth) and converted with the equations of the JFIF specification
bool compare_pnm(const Decoded& d, const std::string& path, double min_psnr, std::string& error) {
  std::vector<uint8_t> file;
  if (!read_file(path, file)) {
    error = "cannot read " + path;
    return false;
  }
  char kind[3] = {};
  int width = 0, height = 0, maxval = 0, consumed = 0;
  if (sscanf(reinterpret_cast<const char*>(file.data()), "%2s %d %d %d%n", kind, &width, &height, &maxval, &consumed) != 4 ||
      maxval != 255 || (strcmp(kind, "P5") && strcmp(kind, "P6"))) {
    error = "unreadable PNM header in " + path;
    return false;
  }
  int channels = kind[1] == '6' ? 3 : 1;
  size_t offset = static_cast<size_t>(consumed) + 1;
  if (width != d.job.width || height != d.job.height || file.size() < offset + 1ull * width * height * channels) {
    error = "PNM size differs from the picture";
    return false;
  }
  if ((channels == 3) != (d.job.components == 3)) {
    error = "PNM colour type differs from the picture";
    return false;
  }
  const Frame& f = d.picture.frame;
  std::vector<uint8_t> model(static_cast<size_t>(width) * height * channels);
  int sx = d.job.sampling == jpeg::SAMPLING_444 ? 1 : 2, sy = d.job.sampling == jpeg::SAMPLING_420 ? 2 : 1;
  auto clamp = [](double v) { return static_cast<uint8_t>(std::min(255.0, std::max(0.0, std::floor(v + 0.5)))); };
  for (int y = 0; y < height; ++y)
    for (int x = 0; x < width; ++x) {
      double luma = f.y[y * f.width + x];
      if (channels == 1) {
        model[static_cast<size_t>(y) * width + x] = static_cast<uint8_t>(luma);
        continue;
      }
      double cb = f.cb[(y / sy) * f.cwidth + x / sx] - 128.0, cr = f.cr[(y / sy) * f.cwidth + x / sx] - 128.0;
      uint8_t* rgb = &model[3 * (static_cast<size_t>(y) * width + x)];
      rgb[0] = clamp(luma + 1.402 * cr);
      rgb[1] = clamp(luma - 0.344136 * cb - 0.714136 * cr);
      rgb[2] = clamp(luma + 1.772 * cb);
    }
  double value = psnr(model.data(), file.data() + offset, model.size());
  printf("picture 0 djpeg PSNR %.2f dB\n", value);
  if (value < min_psnr) {
    char buf[160];
    snprintf(buf, sizeof buf, "picture 0 PSNR %.2f dB against djpeg, below %.1f", value, min_psnr);
    error = buf;
    return false;
  }
  return true;
}

// The scan decoder that the unit bench of hv_vld_mcu uses must read the data
// as the descriptor decoder does, MCU by MCU.
std::string compare_scan(const jpeg::Picture& parsed, const std::vector<uint8_t>& stored, const Decoded& d) {
  jpeg::ScanResult scan = jpeg::decode_scan(parsed, stored);
  const auto& records = d.picture.records;
  char buf[160];
  if (scan.mcus.size() != records.size()) {
    snprintf(buf, sizeof buf, "the scan decoder gives %zu MCUs, the descriptor decoder %zu", scan.mcus.size(),
             records.size());
    return buf;
  }
  for (size_t m = 0; m < records.size(); ++m)
    if (scan.mcus[m].concealed != (records[m].kind == MB_CONCEAL)) {
      snprintf(buf, sizeof buf, "MCU %zu is %s by the scan decoder and %s by the descriptor decoder", m,
               scan.mcus[m].concealed ? "concealed" : "decoded", scan.mcus[m].concealed ? "decoded" : "concealed");
      return buf;
    }
  if (scan.concealed != d.completion.concealed || scan.error != (d.completion.status == STATUS_CONCEALED)) {
    snprintf(buf, sizeof buf, "the scan decoder conceals %d MCUs%s, the descriptor decoder %d with status %d",
             scan.concealed, scan.error ? " with an error" : "", d.completion.concealed, d.completion.status);
    return buf;
  }
  return "";
}

int run(const Options& o) {
  std::vector<Decoded> pictures;
  std::string error;
  int failures = 0;
  auto fail = [&](const std::string& what) {
    printf("FAIL %s: %s\n", o.file.c_str(), what.c_str());
    ++failures;
  };
  if (!decode_file(o.file, pictures, error)) {
    fail(error);
    return 1;
  }

  FILE* yuv = nullptr;
  if (!o.yuv.empty() && !(yuv = fopen(o.yuv.c_str(), "rb"))) fail("cannot read " + o.yuv);
  FILE* out = nullptr;
  if (!o.out.empty() && !(out = fopen(o.out.c_str(), "wb"))) fail("cannot write " + o.out);
  double worst = 99.0;
  for (size_t p = 0; p < pictures.size(); ++p) {
    const Decoded& d = pictures[p];
    std::vector<uint8_t> image = jpeg::planar_image(d.picture, d.job);
    printf("picture %zu %dx%d %s restart %d MCUs %d concealed %d status %s\n", p, d.job.width, d.job.height,
           jpeg::sampling_name(d.job.sampling), d.job.restart_interval, d.completion.mbs, d.completion.concealed,
           d.completion.status == STATUS_OK ? "OK" : "CONCEALED");
    if (o.verbose)
      for (const auto& e : d.completion.errors) printf("  %s\n", e.c_str());
    if (out) fwrite(image.data(), 1, image.size(), out);
    if (yuv) {
      std::vector<uint8_t> ref(image.size());
      if (fread(ref.data(), 1, ref.size(), yuv) != ref.size()) {
        fail("reference yuv ends before picture " + std::to_string(p));
        break;
      }
      size_t luma = static_cast<size_t>(d.job.width) * d.job.height;
      size_t chroma = (image.size() - luma) / 2;
      static const char* names[3] = {"Y", "Cb", "Cr"};
      char line[200];
      int n = snprintf(line, sizeof line, "picture %zu ffmpeg PSNR", p);
      for (int plane = 0; plane < (d.job.components == 3 ? 3 : 1); ++plane) {
        size_t at = plane ? luma + (plane - 1) * chroma : 0, bytes = plane ? chroma : luma;
        double value = psnr(image.data() + at, ref.data() + at, bytes);
        worst = std::min(worst, value);
        n += snprintf(line + n, sizeof line - n, " %s %.2f", names[plane], value);
        if (value < o.min_psnr) {
          char buf[160];
          snprintf(buf, sizeof buf, "picture %zu %s PSNR %.2f dB against ffmpeg, below %.1f", p, names[plane], value,
                   o.min_psnr);
          fail(buf);
        }
      }
      printf("%s dB\n", line);
    }
    if (o.mcus >= 0 && d.completion.mbs != o.mcus)
      fail("picture " + std::to_string(p) + " has " + std::to_string(d.completion.mbs) + " MCUs, expected " +
           std::to_string(o.mcus));
    if (o.concealed_min >= 0 && (d.completion.concealed < o.concealed_min || d.completion.concealed > o.concealed_max))
      fail("picture " + std::to_string(p) + " conceals " + std::to_string(d.completion.concealed) + " MCUs, expected " +
           std::to_string(o.concealed_min) + " to " + std::to_string(o.concealed_max));
    if (!o.status.empty()) {
      bool concealed = d.completion.status == STATUS_CONCEALED;
      if (concealed != (o.status == "concealed"))
        fail("picture " + std::to_string(p) + " completes with " + (concealed ? "CONCEALED" : "OK") + ", expected " +
             o.status);
    }
  }
  if (yuv) {
    uint8_t extra;
    if (fread(&extra, 1, 1, yuv) == 1) fail("reference yuv holds more pictures than the file");
    fclose(yuv);
    printf("lowest PSNR against ffmpeg %.2f dB over %zu pictures\n", worst, pictures.size());
  }
  if (out) fclose(out);
  if (!o.pnm.empty() && !compare_pnm(pictures.front(), o.pnm, o.min_psnr, error)) fail(error);

  // both decoders on the data as given, and on the first picture cut after a stuffed FF that ends an MCU,
  // where the FF is data because the end address cuts it from its 00
  std::vector<uint8_t> file;
  std::vector<jpeg::FilePicture> where;
  if (!read_file(o.file, file) || !jpeg::split_pictures(file, where, error) || where.size() != pictures.size()) {
    fail("cannot split the file again for the scan decoder");
  } else {
    for (size_t p = 0; p < where.size(); ++p) {
      std::vector<uint8_t> one(file.begin() + static_cast<long>(where[p].start), file.begin() + static_cast<long>(where[p].end));
      std::vector<uint8_t> stored(file.begin() + static_cast<long>(where[p].data), file.begin() + static_cast<long>(where[p].end));
      jpeg::Picture parsed;
      if (!jpeg::parse(one, parsed, error)) {
        fail("picture " + std::to_string(p) + ": the scan decoder cannot parse it: " + error);
        continue;
      }
      std::string why = compare_scan(parsed, stored, pictures[p]);
      if (!why.empty()) fail("picture " + std::to_string(p) + ": " + why);
      size_t cut = p == 0 ? jpeg::cut_after_stuffed_ff(parsed, stored) : 0;
      std::vector<Decoded> cut_pictures;
      if (!cut) continue;
      if (!decode_file(o.file, cut_pictures, error, cut)) {
        fail(error);
        continue;
      }
      stored.resize(cut);
      why = compare_scan(parsed, stored, cut_pictures.front());
      if (!why.empty()) fail("picture 0 cut after the stuffed FF at byte " + std::to_string(cut - 1) + ": " + why);
      printf("picture 0 cut after the stuffed FF at byte %zu: %d of %d MCUs concealed\n", cut - 1,
             cut_pictures.front().completion.concealed, cut_pictures.front().completion.mbs);
    }
  }

  // outside the damaged restart intervals the picture must be decoded as if it were whole
  if (!o.clean.empty()) {
    std::vector<Decoded> clean;
    if (!decode_file(o.clean, clean, error)) {
      fail(error);
    } else if (clean.size() != pictures.size()) {
      fail("the clean file holds another number of pictures");
    } else {
      for (size_t p = 0; p < pictures.size(); ++p) {
        const auto& damaged = pictures[p].picture.records;
        const auto& whole = clean[p].picture.records;
        int interval = pictures[p].job.restart_interval;
        int checked = 0;
        for (size_t m = 0; m < damaged.size() && m < whole.size(); ++m) {
          long k = interval ? static_cast<long>(m) / interval : 0;
          if (k >= o.damaged_first && k <= o.damaged_last) continue;
          ++checked;
          if (damaged[m].kind != whole[m].kind || memcmp(damaged[m].pix, whole[m].pix, sizeof damaged[m].pix)) {
            char buf[160];
            snprintf(buf, sizeof buf, "picture %zu MCU %zu (%d, %d) of interval %ld differs from the clean picture", p, m,
                     damaged[m].mb_x, damaged[m].mb_y, k);
            fail(buf);
            break;
          }
        }
        printf("picture %zu: %d MCUs outside intervals %ld to %ld match the clean picture\n", p, checked,
               o.damaged_first, o.damaged_last);
        if (!checked) fail("no MCU outside the damaged intervals to compare");
      }
    }
  }
  printf("RESULT %s\n", failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}

}  // namespace

int main(int argc, char** argv) {
  Options o;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) usage(("missing value for " + arg).c_str());
      return argv[++i];
    };
    if (arg == "--yuv") {
      o.yuv = value();
    } else if (arg == "--pnm") {
      o.pnm = value();
    } else if (arg == "--min-psnr") {
      o.min_psnr = atof(value().c_str());
    } else if (arg == "--mcus") {
      o.mcus = strtol(value().c_str(), nullptr, 0);
    } else if (arg == "--concealed") {
      range(value(), o.concealed_min, o.concealed_max);
    } else if (arg == "--status") {
      o.status = value();
      if (o.status != "ok" && o.status != "concealed") usage("--status wants ok or concealed");
    } else if (arg == "--clean") {
      o.clean = value();
    } else if (arg == "--damaged") {
      range(value(), o.damaged_first, o.damaged_last);
    } else if (arg == "--out") {
      o.out = value();
    } else if (arg == "--verbose") {
      o.verbose = true;
    } else if (arg[0] == '-') {
      usage(("unknown option " + arg).c_str());
    } else {
      o.file = arg;
    }
  }
  if (o.file.empty()) usage("no file given");
  if (!o.clean.empty() && o.damaged_first < 0) usage("--clean wants --damaged");
  return run(o);
}
