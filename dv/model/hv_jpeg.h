#pragma once
#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace hv::jpeg {

constexpr int kBlockCoefs = 64;

// one DHT table as it is carried in the segment and in D_HUFF
struct HuffTable {
  bool present = false;
  std::array<uint8_t, 16> bits{};
  std::vector<uint8_t> values;
};

struct FrameComponent {
  int id = 0;
  int h = 1;
  int v = 1;
  int quant = 0;
};

struct ScanComponent {
  int frame_index = 0;
  int dc_table = 0;
  int ac_table = 0;
};

// a baseline picture up to its first scan, with the scan's data split at the RSTn markers
struct Picture {
  int width = 0;
  int height = 0;
  int restart_interval = 0;
  std::vector<FrameComponent> components;
  std::vector<ScanComponent> scan;
  std::array<HuffTable, 2> dc;
  std::array<HuffTable, 2> ac;
  std::vector<std::vector<uint8_t>> segments;  // stuffing removed
  int rst_markers = 0;
  bool eoi = false;
  size_t scan_offset = 0;  // first byte of entropy-coded data in the file
};

// parses SOI, DQT, DHT, SOF0, DRI, SOS, RSTn and EOI; false with a reason otherwise
bool parse(const std::vector<uint8_t>& file, Picture& picture, std::string& error);

// block order of the scan: component, position in the MCU and the first block of each interval
struct BlockSlot {
  int component = 0;  // index into Picture::scan
  int kind = 0;       // block number inside the MCU
  int dc_table = 0;
  int ac_table = 0;
  bool interval_start = false;
  int segment = 0;
};
std::vector<BlockSlot> block_order(const Picture& picture);

struct Block {
  std::array<int16_t, kBlockCoefs> levels{};  // natural order, 8 * row + column
  bool code_error = false;
  bool index_error = false;
  int symbols = 0;
};

// decodes the blocks of one segment in order until an error or the end of the slots
class EntropyDecoder {
 public:
  explicit EntropyDecoder(const Picture& picture);
  void reset_predictors();
  // false when the block ends with an error
  bool decode_block(const std::vector<uint8_t>& segment, size_t& bit_pos, const BlockSlot& slot,
                    Block& block);

 private:
  struct Decode {
    std::array<int32_t, 17> mincode{};
    std::array<int32_t, 17> maxcode{};
    std::array<int32_t, 17> valptr{};
    std::vector<uint8_t> values;
  };
  static Decode build(const HuffTable& table);
  int decode_symbol(const Decode& table, const std::vector<uint8_t>& segment, size_t& bit_pos,
                    bool dc_limit, bool& invalid) const;

  std::array<Decode, 2> dc_;
  std::array<Decode, 2> ac_;
  std::array<int, 4> pred_{};
};

// the parse stage's records of one picture, from the scan's bytes as stored (first byte after
// SOS up to the end address): restart intervals, resync at RSTn markers and concealment
struct McuRecord {
  bool concealed = false;
  int interval = 0;
  std::vector<Block> blocks;  // in MCU order, empty when concealed
};

struct ScanResult {
  std::vector<McuRecord> mcus;
  int concealed = 0;
  bool error = false;
  int columns = 0;
  int rows = 0;
};

// blocks of one MCU in the order of clause A.2.3, and the MCU grid
std::vector<BlockSlot> mcu_blocks(const Picture& picture, int& columns, int& rows);
ScanResult decode_scan(const Picture& picture, const std::vector<uint8_t>& stored);

// One past the first stuffed FF of the first restart interval that holds the last bit of an MCU,
// or 0 when there is none. An end address there cuts the FF from its 00, so the MCU decodes only
// when the FF is taken as data.
size_t cut_after_stuffed_ff(const Picture& picture, const std::vector<uint8_t>& stored);

// code lengths and codes of a table, clause C.2 of ITU-T T.81, for building test data
struct CodeBook {
  std::array<int, 256> length{};
  std::array<uint32_t, 256> code{};
};
CodeBook code_book(const HuffTable& table);

// the natural position of zig-zag index k
int zigzag(int k);

}  // namespace hv::jpeg
