#pragma once
#include <array>
#include <cstddef>
#include <cstdint>
#include <vector>

namespace ipred_golden {

enum Kind {
  KIND_I4X4 = 0,
  KIND_I8X8 = 1,
  KIND_I16X16 = 2,
  KIND_IPCM = 3,
  KIND_P = 4,
  KIND_B = 5,
  KIND_P_SKIP = 6,
  KIND_B_SKIP = 7,
  KIND_CONCEAL = 8
};

// unfiltered-row record as stored by the neighbour unit
struct Record {
  int kind = 0;
  int slice = 0;
  bool field = false;
  uint8_t luma_last[16] = {};
  uint8_t luma_prev[16] = {};
  uint8_t chroma_last[16] = {};  // Cb and Cr interleaved
  uint8_t chroma_prev[16] = {};
};

struct Macroblock {
  int x = 0;
  int y = 0;  // in MBAFF pictures twice the pair row, plus 1 for the bottom macroblock
  int kind = KIND_I4X4;
  int slice = 0;
  bool field = false;
  int i16_mode = 0;
  int chroma_mode = 0;
  int modes[16] = {};  // Intra4x4PredMode, or Intra8x8PredMode repeated per 8x8 block
  uint32_t res_sent = 0;
  int res[24][16] = {};
  uint8_t pred[24][16] = {};  // blocks from inter prediction, in block order
};

using Block = std::array<uint8_t, 16>;

// neighbour availability of one macroblock (A left, B above, C above right, D above left)
struct Avail {
  bool a = false;
  bool b = false;
  bool c = false;
  bool d = false;
};

class Picture {
 public:
  // with inter_en false the inter links are tied off and inter macroblocks are predicted as zero
  Picture(int width_mbs, int height_mbs, bool mono, bool cip, bool conceal_copy, bool inter_en);

  // the macroblock is reconstructed from the inter prediction blocks
  bool predicted(int kind) const;

  // availability of the macroblock at (x, y) given its kind and slice; the
  // rows above come from the stored records, the left from the decoded one
  Avail avail(int x, int y, int kind, int slice) const;

  // for choosing legal modes: availability of the top, left and top-left
  // samples of a 4x4 or 8x8 block of a macroblock with availability av
  void block_avail(const Avail& av, int blk, bool size8, bool* top, bool* left, bool* corner) const;

  // decodes one macroblock in raster order; returns the 24 blocks it sends
  std::array<Block, 24> decode(const Macroblock& mb);

  // MBAFF frame: macroblocks in pair order, neighbours by clause 6.4.12.2.
  // The rows above come from the decoded picture, not from stored records.
  void set_mbaff(bool on) { mbaff_ = on; }
  bool mbaff() const { return mbaff_; }
  int addr_of(int x, int y) const { return mbaff_ ? 2 * ((y / 2) * w_ + x) + (y & 1) : y * w_ + x; }
  // picture row of row r of a macroblock, rows 16 for luma and 8 for chroma
  int picture_row(int addr, int r, int rows) const;
  uint8_t luma_at(int px, int py) const { return luma_[static_cast<size_t>(py * w_ * 16 + px)]; }
  uint8_t chroma_at(int comp, int px, int py) const { return chroma_[comp][static_cast<size_t>(py * w_ * 8 + px)]; }
  int kind_at(int addr) const { return kind_[addr]; }
  int slice_at(int addr) const { return slice_[addr]; }
  bool field_at(int addr) const { return field_[addr] != 0; }

  // availability of the neighbouring samples a mode of the macroblock reads,
  // for choosing legal modes in MBAFF pictures
  void mbaff_block_avail(const Macroblock& mb, int blk, bool size8, bool* top, bool* left, bool* corner,
                         bool* right) const;
  Avail mbaff_mb_avail(const Macroblock& mb, bool chroma) const;

  // record written for the macroblock at index, and the one served to the
  // row below (which a test may alter)
  const Record& written(int index) const { return written_[index]; }
  Record& stored(int index) { return stored_[index]; }
  const Record& stored(int index) const { return stored_[index]; }

  int width() const { return w_; }
  int height() const { return h_; }

 private:
  struct Sample {
    bool avail;
    int value;
  };
  enum Source { SRC_A, SRC_B, SRC_C, SRC_D, SRC_CURR, SRC_NONE };

  Sample luma_nb(int xN, int yN) const;
  Sample chroma_nb(int comp, int xN, int yN) const;
  int mbaff_locate(const Macroblock& mb, int xN, int yN, int maxW, int maxH, int* xW, int* yW) const;
  Sample mbaff_nb(const Macroblock& mb, int comp, int xN, int yN) const;

  void intra4x4(int blk, int mode);
  void intra8x8(int blk, int mode);
  void intra16x16(int mode);
  void chroma(int comp, int mode);

  int w_, h_;
  bool mono_, cip_, conceal_copy_, inter_en_;
  std::vector<uint8_t> luma_;    // whole picture
  std::vector<uint8_t> chroma_[2];
  std::vector<int> kind_;
  std::vector<int> slice_;
  std::vector<int> field_;
  bool mbaff_ = false;
  std::vector<Record> written_;
  std::vector<Record> stored_;

  // current macroblock
  const Macroblock* mb_ = nullptr;
  Avail av_;
  int pred_luma_[16][16];
  int pred_chroma_[2][8][8];
  uint8_t rec_luma_[16][16];
  uint8_t rec_chroma_[2][8][8];
  bool decoded_[16][16];
};

}  // namespace ipred_golden
