// Residual reconstruction of one macroblock, written from ITU-T H.264 clause 8.5.
#pragma once
#include <cstdint>

namespace itq {

enum MbKind {
  kI4x4 = 0,
  kI8x8 = 1,
  kI16x16 = 2,
  kIPcm = 3,
  kP = 4,
  kB = 5,
  kPSkip = 6,
  kBSkip = 7,
  kConceal = 8
};

constexpr int kLumaDc = 16;
constexpr int kCbDc = 17;
constexpr int kCrDc = 18;
constexpr int kCbAc = 19;
constexpr int kNumCoefBlocks = 27;
constexpr int kNumResBlocks = 24;

// weightScale lists in raster order: 4x4 Intra Y, Cb, Cr, Inter Y, Cb, Cr; 8x8 Intra Y, Inter Y
struct ScalingLists {
  uint8_t list4[6][16];
  uint8_t list8[2][64];
};

struct MbInput {
  int kind = kI4x4;
  int qp = 0;
  bool transform_8x8 = false;
  uint32_t sent = 0;
  int16_t level[kNumCoefBlocks][16] = {};
};

struct MbResidual {
  uint32_t sent = 0;
  int res[kNumResBlocks][16] = {};
};

// Returns false when an intermediate value leaves the 16-bit range that a
// conforming bitstream keeps (the result is then meaningless).
bool reconstruct(const MbInput& in, const ScalingLists& lists, int cb_qp_offset, int cr_qp_offset,
                 MbResidual& out);

int chroma_qp(int qp_y, int offset);

}  // namespace itq
