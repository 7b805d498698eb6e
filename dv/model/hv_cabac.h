#pragma once
#include <cstdint>
#include <vector>

#include "hv_bitreader.h"

namespace hv {

// contexts of 4:2:0 frame and field coding, ctxIdx 0 to 459
constexpr int CABAC_NUM_CTX = 460;

struct CabacCtx {
  uint8_t state;  // pStateIdx
  uint8_t mps;    // valMPS
};

// clause 9.3.1.1, slice_type is an HwSliceType and cabac_init_idc is ignored for I
void cabac_init_contexts(CabacCtx* ctx, int slice_type, int cabac_init_idc, int slice_qp);

// m and n of one context, (0, 0) where the standard has none
void cabac_init_mn(int ctx_idx, int slice_type, int cabac_init_idc, int& m, int& n);

// arithmetic decoding engine, clause 9.3.3.2
class CabacDecoder {
 public:
  CabacDecoder() {}
  explicit CabacDecoder(BitReader* br) : br_(br) {}
  void attach(BitReader* br) { br_ = br; }

  // clause 9.3.1.2, reads 9 bits
  void start();
  int decision(CabacCtx& ctx);
  int bypass();
  int terminate();

  uint32_t range() const { return range_; }
  uint32_t offset() const { return offset_; }
  uint64_t bins() const { return bins_; }
  // last bit taken from the reader
  int last_bit() const { return last_bit_; }

 private:
  void renorm();

  BitReader* br_ = nullptr;
  uint32_t range_ = 510;
  uint32_t offset_ = 0;
  uint64_t bins_ = 0;
  int last_bit_ = 0;
};

// arithmetic encoding engine, clause 9.3.4.2. The output is RBSP bytes
// without emulation prevention.
class CabacEncoder {
 public:
  // starts a new engine after the bits already written
  void start();
  void decision(CabacCtx& ctx, int bin);
  void bypass(int bin);
  // A bin of 1 flushes the engine (EncodeFlush), and its last bit is the
  // rbsp_stop_one_bit after end_of_slice_flag.
  void terminate(int bin);
  // pads the last byte with zero bits
  void finish();

  // raw bits between engines, for pcm_alignment_zero_bit and I_PCM samples
  void put_bits(uint32_t value, int count);
  bool byte_aligned() const { return bit_pos_ == 0; }

  const std::vector<uint8_t>& bytes() const { return out_; }
  uint64_t bits_written() const { return (uint64_t)out_.size() * 8 - (bit_pos_ ? 8 - bit_pos_ : 0); }

 private:
  void put_bit(int bit);
  void write_bit(int bit);
  void renorm();

  uint32_t low_ = 0, range_ = 510;
  int outstanding_ = 0;
  bool first_bit_ = true;
  std::vector<uint8_t> out_;
  int bit_pos_ = 0;  // bits used in the last byte
};

// random bins through both engines and hand-worked init values, returns
// the failure count
int cabac_self_test();

// rangeTabLPS and the state transitions, clause 9.3.3.2.1
extern const uint8_t kCabacRangeLps[64][4];
extern const uint8_t kCabacNextLps[64];

// ctxIdxInc of significant_coeff_flag (frame, field) and
// last_significant_coeff_flag in 8x8 blocks by levelListIdx, table 9-43
extern const uint8_t kCabacSig8x8[2][63];
extern const uint8_t kCabacLast8x8[63];

}  // namespace hv
