#pragma once
#include <cstdint>

namespace hv {

class BitReader;

// scan index to raster index
extern const uint8_t kZigzag4x4[16];
extern const uint8_t kField4x4[16];
extern const uint8_t kZigzag8x8[64];
extern const uint8_t kField8x8[64];

// default scaling lists in zig-zag order, tables 7-3 and 7-4
extern const uint8_t kDefault4x4Intra[16];
extern const uint8_t kDefault4x4Inter[16];
extern const uint8_t kDefault8x8Intra[64];
extern const uint8_t kDefault8x8Inter[64];

// coded_block_pattern by codeNum, table 9-4
extern const uint8_t kCbpIntra420[48];
extern const uint8_t kCbpInter420[48];
extern const uint8_t kCbpIntraMono[16];
extern const uint8_t kCbpInterMono[16];

// QPC by qPI, table 8-15
extern const uint8_t kChromaQp[52];

// loop filter, tables 8-16 and 8-17
extern const uint8_t kAlpha[52];
extern const uint8_t kBeta[52];
extern const uint8_t kTc0[52][3];

// normAdjust, clause 8.5.9
extern const int kNormAdjust4x4[6][3];
extern const int kNormAdjust8x8[6][6];
int norm_adjust4x4(int m, int i, int j);
int norm_adjust8x8(int m, int i, int j);

// The readers return false on a code that matches no entry. nC is -1 for
// 4:2:0 chroma DC and -2 for 4:2:2 chroma DC.
bool read_coeff_token(BitReader& br, int nC, int& trailing_ones, int& total_coeff);
bool read_total_zeros(BitReader& br, int max_num_coeff, int tz_vlc_index, int& total_zeros);
bool read_run_before(BitReader& br, int zeros_left, int& run_before);

}  // namespace hv
