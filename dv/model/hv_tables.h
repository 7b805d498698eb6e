// Hahndorf-VDEC reference model: constant tables of ITU-T H.264.
#pragma once
#include <cstdint>

namespace hv {

class BitReader;

// Zig-zag (frame) and field scans: scan index -> raster index (4*row+col
// or 8*row+col).
extern const uint8_t kZigzag4x4[16];
extern const uint8_t kField4x4[16];
extern const uint8_t kZigzag8x8[64];
extern const uint8_t kField8x8[64];

// Default scaling lists (Tables 7-3, 7-4), in zig-zag order.
extern const uint8_t kDefault4x4Intra[16];
extern const uint8_t kDefault4x4Inter[16];
extern const uint8_t kDefault8x8Intra[64];
extern const uint8_t kDefault8x8Inter[64];

// coded_block_pattern mapping (Table 9-4): [codeNum] -> cbp
extern const uint8_t kCbpIntra420[48];
extern const uint8_t kCbpInter420[48];
extern const uint8_t kCbpIntraMono[16];
extern const uint8_t kCbpInterMono[16];

// Chroma QP (Table 8-15): qPI (0..51) -> QPC
extern const uint8_t kChromaQp[52];

// Deblocking (Tables 8-16, 8-17)
extern const uint8_t kAlpha[52];
extern const uint8_t kBeta[52];
extern const uint8_t kTc0[52][3];

// normAdjust tables (8.5.9)
extern const int kNormAdjust4x4[6][3];
extern const int kNormAdjust8x8[6][6];
int norm_adjust4x4(int m, int i, int j);
int norm_adjust8x8(int m, int i, int j);

// CAVLC (9.2). Each returns false on an invalid code (no match).
// nC: -1 (chroma DC 4:2:0), -2 (chroma DC 4:2:2), or >= 0.
bool read_coeff_token(BitReader& br, int nC, int& trailing_ones, int& total_coeff);
// tzVlcIndex = TotalCoeff; maxNumCoeff 4 (chroma DC 4:2:0), 8 (4:2:2), else 4x4
bool read_total_zeros(BitReader& br, int max_num_coeff, int tz_vlc_index, int& total_zeros);
bool read_run_before(BitReader& br, int zeros_left, int& run_before);

}  // namespace hv
