#include "hv_jpeg_decode.h"

#include <algorithm>
#include <cstring>

#include "hv_idct.h"
#include "hv_mq.h"

namespace hv::jpeg {

namespace {

constexpr int kMarkerSoi = 0xD8;
constexpr int kMarkerEoi = 0xD9;
constexpr int kMarkerSos = 0xDA;
constexpr int kMarkerDqt = 0xDB;
constexpr int kMarkerRst0 = 0xD0;
constexpr int kMarkerRst7 = 0xD7;
constexpr int kEndOfData = -1;
constexpr int kFfRun = 0x100;  // two or more FF bytes before 00, which end the data as a marker does
constexpr int kSliceTypeI = 2;

bool is_rst(int marker) { return marker >= kMarkerRst0 && marker <= kMarkerRst7; }

void put32(std::vector<uint8_t>& v, size_t offset, uint32_t x) {
  for (int i = 0; i < 4; ++i) v[offset + i] = static_cast<uint8_t>(x >> (8 * i));
}

uint32_t read32(const MemReader& mem, uint64_t a) {
  return mem.read8(a) | (mem.read8(a + 1) << 8) | (mem.read8(a + 2) << 16) | (static_cast<uint32_t>(mem.read8(a + 3)) << 24);
}

uint64_t align16(uint64_t a) { return (a + 15) & ~15ull; }

// entropy-coded data up to the next marker, stuffing and fill bytes removed
struct Segment {
  std::vector<uint8_t> bytes;
  int marker = kEndOfData;
};

// A marker is FF followed by a byte other than 00 and FF, with any FF fill
// bytes before it. Every run of FF bytes other than a stuffed FF ends the
// data at its first FF, so two or more FF bytes before 00 end it as well and
// the search passes over them as over a marker other than RSTn and EOI. The
// end address cuts a marker, so a single FF in the last byte is no marker
// and stays data, while a final run of two or more ends the data at its
// first FF as any FF followed by FF does.
std::vector<Segment> split_segments(const std::vector<uint8_t>& data) {
  std::vector<Segment> segments(1);
  size_t pos = 0;
  while (pos < data.size()) {
    uint8_t byte = data[pos];
    if (byte != 0xFF) {
      segments.back().bytes.push_back(byte);
      ++pos;
      continue;
    }
    size_t last = pos;
    while (last + 1 < data.size() && data[last + 1] == 0xFF) ++last;
    if (last + 1 >= data.size()) {
      if (last == pos) segments.back().bytes.push_back(0xFF);
      break;
    }
    uint8_t next = data[last + 1];
    if (next == 0x00 && last == pos) {
      segments.back().bytes.push_back(0xFF);
    } else {
      segments.back().marker = next == 0x00 ? kFfRun : next;
      segments.emplace_back();
    }
    pos = last + 2;
  }
  return segments;
}

// header segments before the scan, with the position after SOS
bool walk_headers(const std::vector<uint8_t>& file, size_t start, size_t limit, std::array<uint8_t, 256>& quant,
                  std::array<bool, 4>& quant_present, size_t& data, std::string& error) {
  if (start + 2 > limit || file[start] != 0xFF || file[start + 1] != kMarkerSoi) {
    error = "no SOI";
    return false;
  }
  size_t pos = start + 2;
  while (pos + 4 <= limit) {
    if (file[pos] != 0xFF) {
      error = "marker expected at byte " + std::to_string(pos - start);
      return false;
    }
    int marker = file[pos + 1];
    if (marker == 0xFF) {
      ++pos;
      continue;
    }
    size_t length = (file[pos + 2] << 8) | file[pos + 3];
    size_t end = pos + 2 + length;
    if (length < 2 || end > limit) {
      error = "header segment runs past the picture";
      return false;
    }
    if (marker == kMarkerDqt) {
      size_t at = pos + 4;
      while (at < end) {
        int precision = file[at] >> 4;
        int index = file[at] & 15;
        if (precision != 0 || index > 3 || at + 65 > end) {
          error = "quantisation table outside baseline";
          return false;
        }
        // DQT holds the table in zig-zag order, D_QUANT in raster order
        for (int k = 0; k < kBlockCoefs; ++k) quant[64 * index + zigzag(k)] = file[at + 1 + k];
        quant_present[index] = true;
        at += 65;
      }
    }
    if (marker == kMarkerSos) {
      data = end;
      return true;
    }
    pos = end;
  }
  error = "no scan";
  return false;
}

// MCU sample layout of the record blocks: luma as the 16x16 of a 4:2:0 macroblock, each chroma component as one 8x8
int luma_block_index(int x, int y) { return 4 * (2 * (y / 8) + x / 8) + 2 * ((y % 8) / 4) + (x % 8) / 4; }
int chroma_block_index(int component, int x, int y) { return (component ? BLK_CR : BLK_CB) + 2 * (y / 4) + x / 4; }

class Decoder {
 public:
  Decoder(const JpegJob& job, DecodedPicture& out) : job_(job), out_(out) {}
  void run(const std::vector<uint8_t>& data);

 private:
  bool decode_mcu(int mcu, const std::vector<uint8_t>& segment, size_t& bit_pos, MbRecord& record, std::string& why);
  void store(const MbRecord& record);
  MbRecord conceal(int mcu);
  MbRecord base_record(int mcu) const;
  void fail(int mcu, const std::string& why);
  int interval_of(int mcu) const { return job_.restart_interval ? mcu / job_.restart_interval : 0; }

  const JpegJob& job_;
  DecodedPicture& out_;
  std::vector<Segment> segments_;
  EntropyDecoder* entropy_ = nullptr;
};

MbRecord Decoder::base_record(int mcu) const {
  MbRecord record;
  record.addr = mcu;
  record.mb_x = mcu % job_.mcu_columns();
  record.mb_y = mcu / job_.mcu_columns();
  record.slice_num = interval_of(mcu);
  record.first_in_slice = mcu == 0;
  record.last_in_slice = record.last_in_pic = mcu == job_.mcus() - 1;
  record.decoded = true;
  return record;
}

void Decoder::fail(int mcu, const std::string& why) {
  out_.error = true;
  char buf[160];
  snprintf(buf, sizeof buf, "MCU %d (%d, %d): %s", mcu, mcu % job_.mcu_columns(), mcu / job_.mcu_columns(),
           why.c_str());
  out_.errors.push_back(buf);
}

bool Decoder::decode_mcu(int mcu, const std::vector<uint8_t>& segment, size_t& bit_pos, MbRecord& record,
                         std::string& why) {
  record = base_record(mcu);
  record.kind = kMcuKind;
  for (int component = 0; component < job_.components; ++component) {
    int blocks = component ? 1 : job_.luma_blocks();
    for (int b = 0; b < blocks; ++b) {
      BlockSlot slot;
      slot.component = component;
      slot.dc_table = job_.dc_table[component];
      slot.ac_table = job_.ac_table[component];
      Block block;
      bool ok = entropy_->decode_block(segment, bit_pos, slot, block);
      if (!ok) {
        why = block.index_error ? "coefficient index past 63" : "invalid Huffman code";
        return false;
      }
      if (bit_pos > 8 * segment.size()) {
        why = "entropy-coded data ends inside the MCU";
        return false;
      }

      // levels as the parse stage sends them, quadrant 0 always
      int first = component == 0 ? 4 * b : component == 1 ? BLK_CB_AC : BLK_CR_AC;
      for (int q = 0; q < 4; ++q) {
        bool nonzero = false;
        for (int k = 0; k < 16; ++k) {
          int v = block.levels[8 * (4 * (q / 2) + k / 4) + 4 * (q % 2) + k % 4];
          record.coef[first + q][k] = static_cast<int16_t>(v);
          nonzero |= v != 0;
        }
        if (q == 0 || nonzero) record.coef_sent |= 1u << (first + q);
      }

      MqBlock mq;
      mq.std = MqStd::kJpeg;
      mq.table_index = job_.quant_table[component];
      int16_t coef[64], residual[64];
      mq_dequant(mq, job_.quant.data(), block.levels.data(), coef);
      idct8x8(coef, residual);

      int residual_first = component == 0 ? 4 * b : component == 1 ? BLK_CB : BLK_CR;
      for (int q = 0; q < 4; ++q) record.res_sent |= 1u << (residual_first + q);
      int bx = component == 0 ? 8 * (b % 2) : 0, by = component == 0 ? 8 * (b / 2) : 0;
      for (int y = 0; y < 8; ++y)
        for (int x = 0; x < 8; ++x) {
          int r = residual[8 * y + x];
          int pixel = std::min(255, std::max(0, 128 + r));
          int index = component == 0 ? luma_block_index(bx + x, by + y) : chroma_block_index(component - 1, x, y);
          int within = 4 * ((by + y) % 4) + (bx + x) % 4;
          record.res[index][within] = static_cast<int16_t>(r);
          record.pix[index][within] = static_cast<uint8_t>(pixel);
        }
    }
  }
  return true;
}

// The concealed MCU takes the Intra16x16 DC rule for luma and the chroma DC
// rule (one value per 4x4 block) for each chroma component, with the left
// neighbour alone, whose last column is in the grid even beyond the crop.
MbRecord Decoder::conceal(int mcu) {
  MbRecord record = base_record(mcu);
  record.kind = MB_CONCEAL;
  record.concealed = true;
  const Frame& f = out_.frame;
  int x0 = record.mb_x * job_.mcu_width(), y0 = record.mb_y * job_.mcu_height();
  int height = job_.mcu_height();
  int luma = 128;
  if (record.mb_x > 0) {
    int sum = 0;
    for (int y = 0; y < height; ++y) sum += f.y[(y0 + y) * f.width + x0 - 1];
    luma = (sum + height / 2) / height;
  }
  for (int y = 0; y < height; ++y)
    for (int x = 0; x < job_.mcu_width(); ++x)
      record.pix[luma_block_index(x, y)][4 * (y % 4) + x % 4] = static_cast<uint8_t>(luma);
  for (int component = 0; component < 2 && job_.components == 3; ++component) {
    const std::vector<uint8_t>& plane = component ? f.cr : f.cb;
    int cx0 = record.mb_x * 8, cy0 = record.mb_y * 8;
    for (int band = 0; band < 2; ++band) {
      int dc = 128;
      if (record.mb_x > 0) {
        int sum = 0;
        for (int y = 0; y < 4; ++y) sum += plane[(cy0 + 4 * band + y) * f.cwidth + cx0 - 1];
        dc = (sum + 2) >> 2;
      }
      for (int y = 4 * band; y < 4 * band + 4; ++y)
        for (int x = 0; x < 8; ++x)
          record.pix[chroma_block_index(component, x, y)][4 * (y % 4) + x % 4] = static_cast<uint8_t>(dc);
    }
  }
  out_.concealed++;
  return record;
}

void Decoder::store(const MbRecord& record) {
  Frame& f = out_.frame;
  int x0 = record.mb_x * job_.mcu_width(), y0 = record.mb_y * job_.mcu_height();
  for (int y = 0; y < job_.mcu_height(); ++y)
    for (int x = 0; x < job_.mcu_width(); ++x)
      f.y[(y0 + y) * f.width + x0 + x] = record.pix[luma_block_index(x, y)][4 * (y % 4) + x % 4];
  if (job_.components == 3) {
    int cx0 = record.mb_x * 8, cy0 = record.mb_y * 8;
    for (int y = 0; y < 8; ++y)
      for (int x = 0; x < 8; ++x) {
        f.cb[(cy0 + y) * f.cwidth + cx0 + x] = record.pix[chroma_block_index(0, x, y)][4 * (y % 4) + x % 4];
        f.cr[(cy0 + y) * f.cwidth + cx0 + x] = record.pix[chroma_block_index(1, x, y)][4 * (y % 4) + x % 4];
      }
  }
  out_.records.push_back(record);
}

void Decoder::run(const std::vector<uint8_t>& data) {
  segments_ = split_segments(data);
  Picture tables;
  tables.dc = job_.dc;
  tables.ac = job_.ac;
  EntropyDecoder entropy(tables);
  entropy_ = &entropy;

  const int total = job_.mcus();
  const int interval = job_.restart_interval;
  size_t segment = 0;
  size_t bit_pos = 0;
  int mcu = 0;
  bool resumed = false;

  // Resynchronisation after an error found in MCU current. A marker RSTn
  // names the first restart interval after the current one whose leading
  // marker carries n. The search starts at the marker that ends the segment
  // named by from, and any marker other than RSTn is passed over. EOI, the
  // end of the data and an RSTn naming an interval after the last end the
  // search and conceal the rest of the picture.
  auto resync = [&](int current, size_t from, int first_concealed) {
    int resume = total;
    size_t s = from;
    if (interval) {
      int current_interval = current / interval;
      for (; s < segments_.size(); ++s) {
        int marker = segments_[s].marker;
        if (marker == kMarkerEoi || marker == kEndOfData) break;
        if (!is_rst(marker)) continue;
        int n = marker - kMarkerRst0;
        int64_t k = current_interval + 1 + (((n - current_interval) % 8) + 8) % 8;
        resume = static_cast<int>(std::min<int64_t>(k * interval, total));
        break;
      }
    }
    for (int m = first_concealed; m < resume; ++m) store(conceal(m));
    mcu = resume;
    segment = s + 1;
    bit_pos = 0;
    resumed = true;
    entropy.reset_predictors();
  };

  entropy.reset_predictors();
  while (mcu < total) {
    // the marker that ends each restart interval but the last
    if (interval && mcu > 0 && mcu % interval == 0 && !resumed) {
      // The search after a complete interval passes over data and markers other than RSTn, as
      // the one after an error does, so only the marker it stops at can be wrong.
      size_t found = segment;
      while (!is_rst(segments_[found].marker) && segments_[found].marker != kMarkerEoi &&
             segments_[found].marker != kEndOfData)
        ++found;
      const int marker = segments_[found].marker;
      int expected = kMarkerRst0 + (mcu / interval - 1) % 8;
      if (marker != expected) {
        char buf[96];
        if (is_rst(marker))
          snprintf(buf, sizeof buf, "RST%d where RST%d ends the interval", marker - kMarkerRst0,
                   expected - kMarkerRst0);
        else if (marker == kEndOfData)
          snprintf(buf, sizeof buf, "data ends where RST%d belongs", expected - kMarkerRst0);
        else
          snprintf(buf, sizeof buf, "EOI where RST%d belongs", expected - kMarkerRst0);
        fail(mcu - 1, buf);
        // a wrong RST number names the interval to resume at by the same rule as after an error
        resync(mcu - 1, found, mcu);
        continue;
      }
      segment = found + 1;
      bit_pos = 0;
      entropy.reset_predictors();
    }

    resumed = false;

    MbRecord record;
    std::string why;
    if (!decode_mcu(mcu, segments_[segment].bytes, bit_pos, record, why)) {
      const int marker = segments_[segment].marker;
      if (why == "entropy-coded data ends inside the MCU" || bit_pos > 8 * segments_[segment].bytes.size()) {
        why = marker == kEndOfData   ? "data ends inside the MCU"
              : marker == kMarkerEoi ? "EOI before the last MCU"
              : is_rst(marker)       ? "RST marker inside the MCU"
              : marker == kFfRun     ? "FF FF 00 inside the MCU"
                                     : "marker inside the MCU";
      }
      fail(mcu, why);
      resync(mcu, segment, mcu);
      continue;
    }
    store(record);
    ++mcu;
  }
  entropy_ = nullptr;
}

}  // namespace

const char* sampling_name(int sampling) {
  static const char* names[4] = {"gray", "4:2:0", "4:2:2", "4:4:4"};
  return names[sampling & 3];
}

bool split_pictures(const std::vector<uint8_t>& file, std::vector<FilePicture>& pictures, std::string& error) {
  pictures.clear();
  size_t pos = 0;
  while (pos + 1 < file.size()) {
    if (file[pos] != 0xFF || file[pos + 1] != kMarkerSoi) {
      if (pictures.empty()) {
        error = "no SOI at the start";
        return false;
      }
      // bytes between pictures are skipped up to the next SOI
      ++pos;
      continue;
    }
    FilePicture picture;
    picture.start = pos;
    std::array<uint8_t, 256> quant{};
    std::array<bool, 4> present{};
    if (!walk_headers(file, pos, file.size(), quant, present, picture.data, error)) {
      error = "picture " + std::to_string(pictures.size()) + ": " + error;
      return false;
    }
    // The data ends one past EOI, as a driver sets the end address, so a marker
    // other than EOI inside the scan stays in the data. A picture without EOI
    // ends where the next one begins.
    size_t at = picture.data;
    picture.end = file.size();
    while (at + 1 < file.size()) {
      if (file[at] != 0xFF) {
        ++at;
        continue;
      }
      int next = file[at + 1];
      if (next != kMarkerEoi && next != kMarkerSoi) {
        at += next == 0xFF ? 1 : 2;
        continue;
      }
      picture.end = next == kMarkerEoi ? at + 2 : at;
      break;
    }
    pictures.push_back(picture);
    pos = picture.end;
  }
  if (pictures.empty()) error = "no picture";
  return !pictures.empty();
}

bool job_from_headers(const std::vector<uint8_t>& file, const FilePicture& where, JpegJob& job, std::string& error) {
  job = JpegJob();
  std::vector<uint8_t> bytes(file.begin() + where.start, file.begin() + where.end);
  Picture picture;
  if (!parse(bytes, picture, error)) return false;
  std::array<bool, 4> quant_present{};
  size_t data = 0;
  if (!walk_headers(file, where.start, where.end, job.quant, quant_present, data, error)) return false;

  job.width = picture.width;
  job.height = picture.height;
  job.restart_interval = picture.restart_interval;
  job.components = static_cast<int>(picture.components.size());
  if (picture.scan.size() != picture.components.size()) {
    error = "the scan does not hold every component";
    return false;
  }
  if (job.components == 1) {
    job.sampling = SAMPLING_GRAY;
  } else if (job.components == 3) {
    const FrameComponent& y = picture.components[picture.scan[0].frame_index];
    for (int c = 1; c < 3; ++c) {
      const FrameComponent& chroma = picture.components[picture.scan[c].frame_index];
      if (chroma.h != 1 || chroma.v != 1) {
        error = "chroma sampling factors other than 1x1";
        return false;
      }
    }
    if (y.h == 2 && y.v == 2)
      job.sampling = SAMPLING_420;
    else if (y.h == 2 && y.v == 1)
      job.sampling = SAMPLING_422;
    else if (y.h == 1 && y.v == 1)
      job.sampling = SAMPLING_444;
    else {
      error = "luma sampling factors " + std::to_string(y.h) + "x" + std::to_string(y.v);
      return false;
    }
  } else {
    error = std::to_string(job.components) + " components";
    return false;
  }
  for (int c = 0; c < job.components; ++c) {
    const ScanComponent& scan = picture.scan[c];
    job.quant_table[c] = picture.components[scan.frame_index].quant;
    job.dc_table[c] = scan.dc_table;
    job.ac_table[c] = scan.ac_table;
    if (job.quant_table[c] > 3 || !quant_present[job.quant_table[c]]) {
      error = "component " + std::to_string(c) + " names a missing quantisation table";
      return false;
    }
  }
  job.dc = picture.dc;
  job.ac = picture.ac;
  job.width_mbs = (job.width + 15) / 16;
  job.height_mbs = (job.height + 15) / 16;
  return true;
}

std::vector<uint8_t> descriptor_bytes(const JpegJob& job) {
  std::vector<uint8_t> d(DESC_BYTES, 0);
  put32(d, 4 * 0, 3u);
  put32(d, 4 * 1, (job.width_mbs & 0x1ff) | ((job.height_mbs & 0x1ff) << 16));
  put32(d, 4 * 2, 0);
  put32(d, 4 * 3, (job.width & 0x1fff) | ((job.height & 0x1fff) << 16));
  put32(d, 4 * 6, static_cast<uint32_t>(job.bs_addr));
  put32(d, 4 * 7, static_cast<uint32_t>(job.bs_addr >> 32) & 0xff);
  put32(d, 4 * 8, job.bs_len);
  put32(d, 4 * 10, static_cast<uint32_t>(job.slice_list_addr));
  put32(d, 4 * 11, static_cast<uint32_t>(job.slice_list_addr >> 32) & 0xff);
  put32(d, 4 * 12, job.slice_count & 0x1ffff);
  put32(d, 4 * 15, static_cast<uint32_t>(job.quant_addr));
  put32(d, 4 * 16, static_cast<uint32_t>(job.quant_addr >> 32) & 0xff);
  put32(d, 4 * 17, static_cast<uint32_t>(job.huff_addr));
  put32(d, 4 * 18, static_cast<uint32_t>(job.huff_addr >> 32) & 0xff);
  put32(d, 4 * 19, static_cast<uint32_t>(job.out_luma));
  put32(d, 4 * 20, static_cast<uint32_t>(job.out_luma >> 32) & 0xff);
  put32(d, 4 * 21, static_cast<uint32_t>(job.out_chroma));
  put32(d, 4 * 22, static_cast<uint32_t>(job.out_chroma >> 32) & 0xff);
  put32(d, 4 * 23, job.out_pitch & 0xffff);
  put32(d, 4 * 24, static_cast<uint32_t>((job.components - 1) & 3) | static_cast<uint32_t>((job.sampling & 3) << 2));
  put32(d, 4 * 25, static_cast<uint32_t>(job.restart_interval & 0xffff));
  uint32_t selectors = 0;
  for (int c = 0; c < job.components; ++c)
    selectors |= static_cast<uint32_t>((job.quant_table[c] & 3) | ((job.dc_table[c] & 1) << 2) | ((job.ac_table[c] & 1) << 3))
                 << (8 * c);
  put32(d, 4 * 26, selectors);
  return d;
}

std::vector<uint8_t> quant_table_bytes(const JpegJob& job) {
  return std::vector<uint8_t>(job.quant.begin(), job.quant.end());
}

std::vector<uint8_t> huff_table_bytes(const JpegJob& job) {
  std::vector<uint8_t> t(HUFF_TABLE_BYTES, 0);
  const HuffTable* tables[4] = {&job.dc[0], &job.dc[1], &job.ac[0], &job.ac[1]};
  for (int i = 0; i < 4; ++i) {
    if (!tables[i]->present) continue;
    size_t base = static_cast<size_t>(HUFF_TABLE_STEP) * i;
    std::copy(tables[i]->bits.begin(), tables[i]->bits.end(), t.begin() + base);
    size_t count = std::min<size_t>(tables[i]->values.size(), HUFF_TABLE_STEP - 16);
    std::copy(tables[i]->values.begin(), tables[i]->values.begin() + count, t.begin() + base + 16);
  }
  return t;
}

std::vector<uint8_t> slice_entry_bytes(const JpegJob& job) {
  std::vector<uint8_t> e(SLICE_ENTRY_BYTES, 0);
  put32(e, 0, static_cast<uint32_t>(job.data_addr));
  put32(e, 4, static_cast<uint32_t>(job.data_addr >> 32) & 0xff);
  put32(e, 8, static_cast<uint32_t>(job.end_addr));
  put32(e, 12, static_cast<uint32_t>(job.end_addr >> 32) & 0xff);
  put32(e, 20, kSliceTypeI);
  return e;
}

uint64_t serialise_job(JpegJob& job, MemImage& mem, uint64_t desc_addr, uint64_t area_addr) {
  uint64_t a = align16(area_addr);
  job.bs_addr = job.data_addr;
  job.bs_len = static_cast<uint32_t>(job.end_addr - job.data_addr);
  job.quant_addr = a;
  mem.write(a, quant_table_bytes(job));
  a += QUANT_TABLE_BYTES;
  job.huff_addr = a;
  mem.write(a, huff_table_bytes(job));
  a += HUFF_TABLE_BYTES;
  job.slice_list_addr = a;
  job.slice_count = 1;
  mem.write(a, slice_entry_bytes(job));
  a += SLICE_ENTRY_BYTES;
  mem.write(desc_addr, descriptor_bytes(job));
  return align16(a);
}

int read_job(const MemReader& mem, uint64_t desc_addr, const StreamConfig& sc, JpegJob& job, std::string& error) {
  job = JpegJob();
  uint32_t w[64];
  for (int i = 0; i < 64; ++i) w[i] = read32(mem, desc_addr + 4 * i);
  auto address = [&](int word) { return w[word] | (static_cast<uint64_t>(w[word + 1] & 0xff) << 32); };
  int standard = w[0] & 3;
  int structure = (w[0] >> 2) & 3;
  bool conceal_ref_valid = (w[0] >> 14) & 1;
  int conceal_ref_dpb = (w[0] >> 21) & 31;
  job.width_mbs = w[1] & 0x1ff;
  job.height_mbs = (w[1] >> 16) & 0x1ff;
  int crop_x = w[2] & 0x1fff, crop_y = (w[2] >> 16) & 0x1fff;
  job.width = w[3] & 0x1fff;
  job.height = (w[3] >> 16) & 0x1fff;
  job.bs_addr = address(6);
  job.bs_len = w[8];
  job.slice_list_addr = address(10);
  job.slice_count = w[12] & 0x1ffff;
  job.quant_addr = address(15);
  job.huff_addr = address(17);
  job.out_luma = address(19);
  job.out_chroma = address(21);
  job.out_pitch = w[23] & 0xffff;
  job.components = static_cast<int>(w[24] & 3) + 1;
  job.sampling = static_cast<int>((w[24] >> 2) & 3);
  job.restart_interval = static_cast<int>(w[25] & 0xffff);
  for (int c = 0; c < 3; ++c) {
    uint32_t byte = (w[26] >> (8 * c)) & 0xff;
    job.quant_table[c] = byte & 3;
    job.dc_table[c] = (byte >> 2) & 1;
    job.ac_table[c] = (byte >> 3) & 1;
  }

  // validation
  auto bad = [&](const char* why) {
    error = why;
    return STATUS_DESC_ERROR;
  };
  if (standard != sc.std) return bad("D_CTRL.STD differs from S_CFG.STD");
  if (job.width_mbs < 3 || job.height_mbs < 3 || job.width_mbs > sc.width_mbs || job.height_mbs > sc.height_mbs)
    return bad("picture size out of range");

  // only TARGET_DPB is exempt for JPEG
  if (conceal_ref_valid && conceal_ref_dpb >= sc.n_dpb) return bad("CONCEAL_REF_DPB not below N_DPB");
  if ((w[28] & 0x80) && static_cast<int>(w[28] & 31) >= sc.n_dpb) return bad("D_COLOC DPB index not below N_DPB");
  if (structure != 0 && !sc.interlaced) return bad("field or MBAFF structure in a progressive stream");
  if (structure != 0 && (job.height_mbs & 1)) return bad("field or MBAFF structure with an odd HEIGHT_MBS");
  if (job.components != (job.sampling == SAMPLING_GRAY ? 1 : 3)) return bad("component count does not fit the sampling");
  int mcus = job.width && job.height ? job.mcus() : 0;
  if (job.slice_count == 0 || static_cast<int64_t>(job.slice_count) > mcus) return bad("D_SLICE_COUNT out of range");
  if (static_cast<uint64_t>(job.bs_len) > static_cast<uint64_t>(mcus) * 2048 + 1024) return bad("D_BS_LEN too large");
  if (job.width < 1 || job.height < 1 || crop_x || crop_y || job.width > 16 * job.width_mbs ||
      job.height > 16 * job.height_mbs)
    return bad("crop window");
  if (job.out_pitch < static_cast<uint32_t>(std::max(job.width, job.chroma_row_bytes())) || (job.out_pitch & 15) ||
      (job.out_luma & 15) || (job.out_chroma & 15))
    return bad("output pitch or alignment");
  if (!job.quant_addr || !job.huff_addr) return bad("no quantisation or Huffman table");
  if (job.slice_count != 1) return bad("D_SLICE_COUNT is not 1");

  // tables and the slice entry
  for (int k = 0; k < QUANT_TABLE_BYTES; ++k) job.quant[k] = mem.read8(job.quant_addr + k);
  HuffTable* tables[4] = {&job.dc[0], &job.dc[1], &job.ac[0], &job.ac[1]};
  for (int i = 0; i < 4; ++i) {
    uint64_t base = job.huff_addr + static_cast<uint64_t>(HUFF_TABLE_STEP) * i;
    int total = 0;
    for (int k = 0; k < 16; ++k) {
      tables[i]->bits[k] = mem.read8(base + k);
      total += tables[i]->bits[k];
    }
    total = std::min(total, HUFF_TABLE_STEP - 16);
    tables[i]->values.resize(total);
    for (int k = 0; k < total; ++k) tables[i]->values[k] = mem.read8(base + 16 + k);
    tables[i]->present = true;
  }
  job.data_addr = read32(mem, job.slice_list_addr) | (static_cast<uint64_t>(read32(mem, job.slice_list_addr + 4) & 0xff) << 32);
  job.end_addr = read32(mem, job.slice_list_addr + 8) | (static_cast<uint64_t>(read32(mem, job.slice_list_addr + 12) & 0xff) << 32);
  return STATUS_OK;
}

DecodedPicture decode(const JpegJob& job, const MemReader& mem) {
  DecodedPicture out;
  out.mcus = job.mcus();
  int grid_width = job.mcu_columns() * job.mcu_width(), grid_height = job.mcu_rows() * job.mcu_height();
  int chroma_grid = job.components == 3 ? 8 : 0;
  out.frame.alloc(grid_width, grid_height, chroma_grid * job.mcu_columns(), chroma_grid * job.mcu_rows());

  // a slice entry outside D_BS_ADDR and D_BS_LEN conceals the whole picture
  std::vector<uint8_t> data;
  if (job.data_addr < job.bs_addr || job.end_addr > job.bs_addr + job.bs_len || job.end_addr <= job.data_addr) {
    out.error = true;
    out.errors.push_back("slice entry outside D_BS_ADDR and D_BS_LEN");
  } else {
    data.resize(job.end_addr - job.data_addr);
    for (size_t k = 0; k < data.size(); ++k) data[k] = mem.read8(job.data_addr + k);
  }
  Decoder decoder(job, out);
  decoder.run(data);
  return out;
}

Completion hw_decode(const MemReader& mem, uint64_t desc_addr, const StreamConfig& sc, DecodedPicture* picture,
                     JpegJob* job_out) {
  Completion c;
  JpegJob job;
  std::string error;
  int status = read_job(mem, desc_addr, sc, job, error);
  if (job_out) *job_out = job;
  if (status != STATUS_OK) {
    c.status = status;
    c.errors.push_back(error);
    return c;
  }
  DecodedPicture decoded = decode(job, mem);
  c.mbs = decoded.mcus;
  c.concealed = decoded.concealed;
  c.errors = decoded.errors;
  c.status = decoded.error ? STATUS_CONCEALED : STATUS_OK;
  if (picture) *picture = std::move(decoded);
  return c;
}

std::vector<uint8_t> planar_image(const DecodedPicture& picture, const JpegJob& job) {
  const Frame& f = picture.frame;
  std::vector<uint8_t> out;
  for (int y = 0; y < job.height; ++y) out.insert(out.end(), &f.y[y * f.width], &f.y[y * f.width] + job.width);
  if (job.components == 3) {
    int rows = job.chroma_rows(), columns = job.chroma_width();
    for (const std::vector<uint8_t>* plane : {&f.cb, &f.cr})
      for (int y = 0; y < rows; ++y)
        out.insert(out.end(), plane->begin() + y * f.cwidth, plane->begin() + y * f.cwidth + columns);
  }
  return out;
}

void write_output(const DecodedPicture& picture, const JpegJob& job, MemImage& mem) {
  const Frame& f = picture.frame;
  for (int y = 0; y < job.height; ++y) mem.write(job.out_luma + static_cast<uint64_t>(y) * job.out_pitch, &f.y[y * f.width], job.width);
  if (job.components != 3) return;
  std::vector<uint8_t> row(job.chroma_row_bytes());
  for (int y = 0; y < job.chroma_rows(); ++y) {
    for (int x = 0; x < job.chroma_width(); ++x) {
      row[2 * x] = f.cb[y * f.cwidth + x];
      row[2 * x + 1] = f.cr[y * f.cwidth + x];
    }
    mem.write(job.out_chroma + static_cast<uint64_t>(y) * job.out_pitch, row);
  }
}

}  // namespace hv::jpeg
