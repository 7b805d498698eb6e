#include "hv_jpeg.h"

#include <algorithm>

namespace hv::jpeg {

namespace {

constexpr int kZigzag[kBlockCoefs] = {
    0,  1,  8,  16, 9,  2,  3,  10, 17, 24, 32, 25, 18, 11, 4,  5,  12, 19, 26, 33, 40, 48,
    41, 34, 27, 20, 13, 6,  7,  14, 21, 28, 35, 42, 49, 56, 57, 50, 43, 36, 29, 22, 15, 23,
    30, 37, 44, 51, 58, 59, 52, 45, 38, 31, 39, 46, 53, 60, 61, 54, 47, 55, 62, 63};

constexpr int kDcSymbols = 16;
constexpr int kDcSizeMax = 11;
constexpr int kAcSizeMax = 10;

int read_u16(const std::vector<uint8_t>& data, size_t pos) { return (data[pos] << 8) | data[pos + 1]; }

int read_bit(const std::vector<uint8_t>& segment, size_t& bit_pos) {
  size_t byte = bit_pos >> 3;
  int bit = byte < segment.size() ? (segment[byte] >> (7 - (bit_pos & 7))) & 1 : 0;
  bit_pos++;
  return bit;
}

int receive(const std::vector<uint8_t>& segment, size_t& bit_pos, int size) {
  int value = 0;
  for (int i = 0; i < size; i++) value = (value << 1) | read_bit(segment, bit_pos);
  return value;
}

// clause F.2.2.1
int extend(int value, int size) {
  if (size == 0) return 0;
  return value < (1 << (size - 1)) ? value - (1 << size) + 1 : value;
}

}  // namespace

int zigzag(int k) { return kZigzag[k]; }

bool parse(const std::vector<uint8_t>& file, Picture& picture, std::string& error) {
  picture = Picture();
  size_t pos = 0;
  if (file.size() < 4 || file[0] != 0xFF || file[1] != 0xD8) {
    error = "no SOI";
    return false;
  }
  pos = 2;
  bool frame = false;
  while (pos + 4 <= file.size()) {
    if (file[pos] != 0xFF) {
      error = "marker expected at byte " + std::to_string(pos);
      return false;
    }
    int marker = file[pos + 1];
    if (marker == 0xFF) {
      pos++;
      continue;
    }
    if (marker == 0xD9) {
      picture.eoi = true;
      return frame;
    }
    size_t length = read_u16(file, pos + 2);
    size_t body = pos + 4;
    size_t end = pos + 2 + length;
    if (length < 2 || end > file.size()) {
      error = "segment runs past the file";
      return false;
    }
    switch (marker) {
      case 0xC0: {
        picture.height = read_u16(file, body + 1);
        picture.width = read_u16(file, body + 3);
        int count = file[body + 5];
        for (int c = 0; c < count; c++) {
          FrameComponent component;
          component.id = file[body + 6 + 3 * c];
          component.h = file[body + 7 + 3 * c] >> 4;
          component.v = file[body + 7 + 3 * c] & 15;
          component.quant = file[body + 8 + 3 * c];
          picture.components.push_back(component);
        }
        frame = true;
        break;
      }
      case 0xC1:
      case 0xC2:
      case 0xC3:
      case 0xC9:
      case 0xCA:
      case 0xCB:
        error = "not a baseline frame";
        return false;
      case 0xC4: {
        size_t at = body;
        while (at < end) {
          int table_class = file[at] >> 4;
          int index = file[at] & 15;
          if (index > 1 || table_class > 1) {
            error = "Huffman table outside baseline";
            return false;
          }
          HuffTable& table = table_class ? picture.ac[index] : picture.dc[index];
          table = HuffTable();
          table.present = true;
          int total = 0;
          for (int i = 0; i < 16; i++) {
            table.bits[i] = file[at + 1 + i];
            total += table.bits[i];
          }
          table.values.assign(file.begin() + at + 17, file.begin() + at + 17 + total);
          at += 17 + total;
        }
        break;
      }
      case 0xDD:
        picture.restart_interval = read_u16(file, body);
        break;
      case 0xDA: {
        int count = file[body];
        for (int c = 0; c < count; c++) {
          int id = file[body + 1 + 2 * c];
          ScanComponent scan;
          scan.frame_index = -1;
          for (size_t f = 0; f < picture.components.size(); f++) {
            if (picture.components[f].id == id) scan.frame_index = int(f);
          }
          if (scan.frame_index < 0) {
            error = "scan names an unknown component";
            return false;
          }
          scan.dc_table = file[body + 2 + 2 * c] >> 4;
          scan.ac_table = file[body + 2 + 2 * c] & 15;
          picture.scan.push_back(scan);
        }
        // entropy-coded data up to the next marker other than RSTn, stuffing and fill bytes removed
        pos = end;
        picture.scan_offset = end;
        picture.segments.emplace_back();
        while (pos < file.size()) {
          if (file[pos] != 0xFF) {
            picture.segments.back().push_back(file[pos++]);
            continue;
          }
          size_t last = pos;
          while (last + 1 < file.size() && file[last + 1] == 0xFF) last++;
          if (last + 1 >= file.size()) break;
          int next = file[last + 1];
          if (next == 0x00 && last == pos) {
            picture.segments.back().push_back(0xFF);
            pos += 2;
          } else if (next >= 0xD0 && next <= 0xD7) {
            picture.rst_markers++;
            picture.segments.emplace_back();
            pos = last + 2;
          } else {
            // another marker, or FF FF 00, which clause F.2.2.5 reads as a marker
            pos = last;
            break;
          }
        }
        if (pos + 1 < file.size() && file[pos + 1] == 0xD9) picture.eoi = true;
        if (!frame) error = "scan before the frame header";
        return frame;
      }
      default:
        break;
    }
    pos = end;
  }
  error = "no scan";
  return false;
}

std::vector<BlockSlot> block_order(const Picture& picture) {
  std::vector<BlockSlot> order;
  int hmax = 1;
  int vmax = 1;
  for (const FrameComponent& component : picture.components) {
    hmax = std::max(hmax, component.h);
    vmax = std::max(vmax, component.v);
  }
  int units = 0;
  auto add_unit = [&](std::vector<BlockSlot> blocks) {
    if (picture.restart_interval && units % picture.restart_interval == 0 && units > 0) {
      blocks.front().interval_start = true;
    }
    int segment = picture.restart_interval ? units / picture.restart_interval : 0;
    for (BlockSlot& slot : blocks) slot.segment = segment;
    order.insert(order.end(), blocks.begin(), blocks.end());
    units++;
  };
  if (picture.scan.size() == 1) {
    // clause A.2.2: a non-interleaved scan covers the component's own block grid
    const ScanComponent& scan = picture.scan[0];
    const FrameComponent& component = picture.components[scan.frame_index];
    int width = (picture.width * component.h + hmax - 1) / hmax;
    int height = (picture.height * component.v + vmax - 1) / vmax;
    int columns = (width + 7) / 8;
    int rows = (height + 7) / 8;
    for (int unit = 0; unit < columns * rows; unit++) {
      add_unit({BlockSlot{0, 0, scan.dc_table, scan.ac_table, false, 0}});
    }
  } else {
    int columns = (picture.width + 8 * hmax - 1) / (8 * hmax);
    int rows = (picture.height + 8 * vmax - 1) / (8 * vmax);
    for (int unit = 0; unit < columns * rows; unit++) {
      std::vector<BlockSlot> blocks;
      for (size_t c = 0; c < picture.scan.size(); c++) {
        const ScanComponent& scan = picture.scan[c];
        const FrameComponent& component = picture.components[scan.frame_index];
        for (int block = 0; block < component.h * component.v; block++) {
          blocks.push_back(
              BlockSlot{int(c), int(blocks.size()), scan.dc_table, scan.ac_table, false, 0});
        }
      }
      add_unit(blocks);
    }
  }
  if (!order.empty()) order.front().interval_start = true;
  return order;
}

// clause C.2 (Figures C.1 and C.2) and Figure F.15
EntropyDecoder::Decode EntropyDecoder::build(const HuffTable& table) {
  Decode decode;
  decode.values = table.values;
  std::vector<int> sizes;
  for (int length = 1; length <= 16; length++) {
    for (int i = 0; i < table.bits[length - 1]; i++) sizes.push_back(length);
  }
  std::vector<int> codes(sizes.size());
  int code = 0;
  size_t k = 0;
  int size = sizes.empty() ? 0 : sizes[0];
  while (k < sizes.size()) {
    while (k < sizes.size() && sizes[k] == size) {
      codes[k++] = code++;
    }
    code <<= 1;
    size++;
  }
  int j = 0;
  for (int length = 1; length <= 16; length++) {
    if (table.bits[length - 1] == 0) {
      decode.maxcode[length] = -1;
      continue;
    }
    decode.valptr[length] = j;
    decode.mincode[length] = codes[j];
    j += table.bits[length - 1];
    decode.maxcode[length] = codes[j - 1];
  }
  return decode;
}

CodeBook code_book(const HuffTable& table) {
  CodeBook book;
  int code = 0;
  size_t index = 0;
  for (int length = 1; length <= 16; length++) {
    for (int i = 0; i < table.bits[length - 1]; i++) {
      int symbol = table.values[index++];
      book.length[symbol] = length;
      book.code[symbol] = uint32_t(code++);
    }
    code <<= 1;
  }
  return book;
}

EntropyDecoder::EntropyDecoder(const Picture& picture) {
  for (int i = 0; i < 2; i++) {
    dc_[i] = build(picture.dc[i]);
    ac_[i] = build(picture.ac[i]);
  }
}

void EntropyDecoder::reset_predictors() { pred_.fill(0); }

// Figure F.16
int EntropyDecoder::decode_symbol(const Decode& table, const std::vector<uint8_t>& segment,
                                  size_t& bit_pos, bool dc_limit, bool& invalid) const {
  int code = read_bit(segment, bit_pos);
  int length = 1;
  while (code > table.maxcode[length]) {
    if (length == 16) {
      invalid = true;
      return 0;
    }
    code = (code << 1) | read_bit(segment, bit_pos);
    length++;
  }
  int index = table.valptr[length] + code - table.mincode[length];
  if (dc_limit && index >= kDcSymbols) {
    invalid = true;
    return 0;
  }
  return table.values[index];
}

// Figures F.12 to F.14, stopping at the first error
bool EntropyDecoder::decode_block(const std::vector<uint8_t>& segment, size_t& bit_pos,
                                  const BlockSlot& slot, Block& block) {
  block = Block();
  bool invalid = false;
  size_t start = bit_pos;
  int t = decode_symbol(dc_[slot.dc_table], segment, bit_pos, true, invalid);
  block.symbols++;
  if (invalid || t > kDcSizeMax) {
    block.code_error = true;
    bit_pos = start;
    return false;
  }
  int diff = extend(receive(segment, bit_pos, t), t);
  pred_[slot.component] = int16_t(pred_[slot.component] + diff);
  block.levels[0] = int16_t(pred_[slot.component]);
  int k = 1;
  while (true) {
    size_t symbol_start = bit_pos;
    int rs = decode_symbol(ac_[slot.ac_table], segment, bit_pos, false, invalid);
    block.symbols++;
    int size = rs & 15;
    int run = rs >> 4;
    if (invalid || size > kAcSizeMax) {
      block.code_error = true;
      bit_pos = symbol_start;
      return false;
    }
    if (size == 0) {
      if (run != 15) break;
      if (k + 16 > kBlockCoefs - 1) {
        block.index_error = true;
        return false;
      }
      k += 16;
      continue;
    }
    k += run;
    if (k > kBlockCoefs - 1) {
      // the parse stage consumes the failing symbol with its magnitude bits
      receive(segment, bit_pos, size);
      block.index_error = true;
      return false;
    }
    block.levels[kZigzag[k]] = int16_t(extend(receive(segment, bit_pos, size), size));
    if (k == kBlockCoefs - 1) break;
    k++;
  }
  return true;
}

std::vector<BlockSlot> mcu_blocks(const Picture& picture, int& columns, int& rows) {
  int hmax = 1;
  int vmax = 1;
  for (const FrameComponent& component : picture.components) {
    hmax = std::max(hmax, component.h);
    vmax = std::max(vmax, component.v);
  }
  std::vector<BlockSlot> slots;
  if (picture.scan.size() == 1) {
    const ScanComponent& scan = picture.scan[0];
    const FrameComponent& component = picture.components[scan.frame_index];
    int width = (picture.width * component.h + hmax - 1) / hmax;
    int height = (picture.height * component.v + vmax - 1) / vmax;
    columns = (width + 7) / 8;
    rows = (height + 7) / 8;
    slots.push_back(BlockSlot{0, 0, scan.dc_table, scan.ac_table, false, 0});
    return slots;
  }
  columns = (picture.width + 8 * hmax - 1) / (8 * hmax);
  rows = (picture.height + 8 * vmax - 1) / (8 * vmax);
  for (size_t c = 0; c < picture.scan.size(); c++) {
    const ScanComponent& scan = picture.scan[c];
    const FrameComponent& component = picture.components[scan.frame_index];
    for (int block = 0; block < component.h * component.v; block++) {
      slots.push_back(BlockSlot{int(c), int(slots.size()), scan.dc_table, scan.ac_table, false, 0});
    }
  }
  return slots;
}

// Decoding follows clauses E.2.4 and F.2.2 over the bytes with the 00 after every stored FF
// removed. NEXTBYTE (clause F.2.2.5) takes an FF followed by anything but 00 as a marker, so the
// data ends at the first FF of every run that is not a stuffed FF, which is the first fill byte
// of a marker or the first FF of a malformed FF FF 00, and an MCU that needs a bit there fails.
// An error stops the interval, and the next RSTn at or after the following byte boundary, or at
// the run that stopped the MCU, resumes decoding at the first interval after the current one that
// follows an interval whose number modulo 8 is n. MCUs up to that interval are concealed, or to
// the end of the picture when no RSTn follows or the RSTn names an interval after the last.
ScanResult decode_scan(const Picture& picture, const std::vector<uint8_t>& stored) {
  ScanResult result;
  std::vector<BlockSlot> slots = mcu_blocks(picture, result.columns, result.rows);
  const int total = result.columns * result.rows;
  const int restart = picture.restart_interval;

  std::vector<uint8_t> kept;
  std::vector<size_t> kept_at;
  std::vector<size_t> kept_before(stored.size() + 1);
  for (size_t i = 0; i < stored.size(); i++) {
    kept_before[i] = kept.size();
    if (stored[i] == 0x00 && i > 0 && stored[i - 1] == 0xFF) continue;
    kept.push_back(stored[i]);
    kept_at.push_back(i);
  }
  kept_before[stored.size()] = kept.size();
  const size_t end_bits = kept.size() * 8;

  // where the data ends, at the first FF of each run
  std::vector<size_t> stop_kept;
  std::vector<size_t> stop_stored;
  for (size_t i = 0; i + 1 < stored.size(); i++) {
    if (stored[i] != 0xFF || stored[i + 1] == 0x00 || (i > 0 && stored[i - 1] == 0xFF)) continue;
    stop_kept.push_back(kept_before[i]);
    stop_stored.push_back(i);
  }

  int mcu = 0;
  int interval = 0;
  int in_interval = 0;
  auto record = [&](bool concealed, std::vector<Block> blocks) {
    McuRecord rec;
    rec.concealed = concealed;
    rec.interval = interval;
    rec.blocks = std::move(blocks);
    result.mcus.push_back(std::move(rec));
    if (concealed) result.concealed++;
    mcu++;
    if (restart && ++in_interval == restart) {
      in_interval = 0;
      interval++;
    }
  };
  auto conceal_to_end = [&]() {
    result.error = true;
    while (mcu < total) record(true, {});
  };

  EntropyDecoder decoder(picture);
  size_t bit_pos = 0;
  while (mcu < total) {
    decoder.reset_predictors();
    bool failed = false;
    size_t stop = 0;
    size_t limit_bits = end_bits;
    while (mcu < total && !failed) {
      stop = size_t(std::lower_bound(stop_kept.begin(), stop_kept.end(), (bit_pos + 7) / 8) -
                    stop_kept.begin());
      limit_bits = stop < stop_kept.size() ? std::min(end_bits, 8 * stop_kept[stop]) : end_bits;
      std::vector<Block> blocks;
      for (const BlockSlot& slot : slots) {
        Block block;
        if (!decoder.decode_block(kept, bit_pos, slot, block) || bit_pos > limit_bits) {
          failed = true;
          break;
        }
        blocks.push_back(block);
      }
      if (failed) break;
      record(false, std::move(blocks));
      if (restart && in_interval == 0) break;
    }
    if (mcu >= total) break;
    if (failed && !restart) {
      conceal_to_end();
      break;
    }

    // the marker search starts at the byte boundary at or after the bit position
    size_t first_kept = (bit_pos + 7) / 8;
    size_t at = first_kept < kept.size() ? kept_at[first_kept] : stored.size();
    if (failed && bit_pos > limit_bits) {
      at = stop < stop_stored.size() ? stop_stored[stop] : stored.size();
    }
    int base = failed ? interval + 1 : interval;
    bool resumed = false;
    while (!resumed) {
      while (at + 1 < stored.size() &&
             !(stored[at] == 0xFF && stored[at + 1] != 0x00 && stored[at + 1] != 0xFF)) {
        at++;
      }
      if (at + 1 >= stored.size() || stored[at + 1] == 0xD9) break;
      int code = stored[at + 1];
      if (code >= 0xD0 && code <= 0xD7) {
        // the marker that ends interval k is RSTm with m = k modulo 8 (Table B.1)
        int ahead = ((code & 7) + 1 - base) & 7;
        if (failed || ahead != 0) result.error = true;
        int target = base + ahead;
        while (mcu < total && !(interval == target && in_interval == 0)) record(true, {});
        bit_pos = kept_before[at + 2] * 8;
        resumed = true;
      } else {
        at += 2;
      }
    }
    if (!resumed) {
      conceal_to_end();
      break;
    }
  }
  return result;
}

size_t cut_after_stuffed_ff(const Picture& picture, const std::vector<uint8_t>& stored) {
  // the data up to the first marker, stuffing removed
  std::vector<uint8_t> kept;
  std::vector<size_t> kept_at;
  for (size_t i = 0; i < stored.size(); i++) {
    if (stored[i] == 0x00 && i > 0 && stored[i - 1] == 0xFF) continue;
    if (stored[i] == 0xFF && (i + 1 >= stored.size() || stored[i + 1] != 0x00)) break;
    kept.push_back(stored[i]);
    kept_at.push_back(i);
  }

  int columns = 0;
  int rows = 0;
  std::vector<BlockSlot> slots = mcu_blocks(picture, columns, rows);
  const int total = columns * rows;
  const int count = picture.restart_interval ? std::min(picture.restart_interval, total) : total;
  EntropyDecoder decoder(picture);
  size_t bit_pos = 0;
  for (int mcu = 0; mcu < count; mcu++) {
    for (const BlockSlot& slot : slots) {
      Block block;
      if (!decoder.decode_block(kept, bit_pos, slot, block) || bit_pos > 8 * kept.size()) return 0;
    }
    size_t last = (bit_pos - 1) / 8;
    if (kept[last] == 0xFF) return kept_at[last] + 1;
  }
  return 0;
}

}  // namespace hv::jpeg
