// Loop filter reference written from ITU-T H.264, clause 8.7.
#pragma once
#include <cstdint>
#include <vector>

namespace dbf {

// One line of samples across an edge, p[0] = p0 ... p[3] = p3, q likewise.
// Returns true when filterSamplesFlag was set.
bool filter_line(int* p, int* q, bool chroma, int bs, int index_a, int index_b);

// Block motion of one 4x4 block (luma4x4BlkIdx order in MbInfo).
struct BlockMotion {
  bool valid[2] = {false, false};
  int ref[2] = {0, 0};
  int mv_x[2] = {0, 0}, mv_y[2] = {0, 0};
};

enum MbKind { I4X4 = 0, I8X8 = 1, I16X16 = 2, IPCM = 3, P = 4, B = 5, P_SKIP = 6, B_SKIP = 7, CONCEAL = 8 };

struct MbInfo {
  int kind = I4X4;
  int qp = 26;
  bool transform_8x8 = false;
  bool nz[16] = {};  // luma4x4BlkIdx order
  BlockMotion motion[16];
  int slice_num = 0;
  int idc = 0;
  int alpha_offset_div2 = 0, beta_offset_div2 = 0;
  bool field = false;  // a field macroblock of an MBAFF frame
};

struct Picture {
  int width_mbs = 0, height_mbs = 0;
  bool mono = false;
  bool field = false;  // a field picture, every macroblock a field macroblock
  bool mbaff = false;  // an MBAFF frame, macroblock 2p + b is the bottom (b 1) or top of pair p
  int cb_qp_offset = 0, cr_qp_offset = 0;
  std::vector<uint8_t> luma;  // width_mbs*16 x height_mbs*16, raster
  std::vector<uint8_t> cb, cr;
  std::vector<MbInfo> mbs;
  int luma_stride() const { return width_mbs * 16; }
  int chroma_stride() const { return width_mbs * 8; }
};

bool is_intra(int kind);

// bS between block blk_p of p and blk_q of q in an MBAFF frame, with the field flags of
// both macroblocks. Field pictures give the same result with both flags set.
int mbaff_bs(const MbInfo& p, int blk_p, const MbInfo& q, int blk_q, bool mb_edge, bool vertical);
int blk_index(int bx, int by);  // 4x4 block coordinates -> luma4x4BlkIdx

// Count of luma and chroma lines filtered per bS, for coverage reports.
extern long bs_lines[5];

// One line across an edge as the filter saw it. sensitive is set when bS 1
// would change p0 or q0, so a wrong choice between bS 0 and 1 shows in the output.
struct LineTrace {
  int mb, comp, edge, line, bs;
  bool vertical, sensitive;
};
extern std::vector<LineTrace>* line_trace;

// Lines of field pictures where a field rule decides bS: [0] bS 3 on a horizontal macroblock
// edge with an intra side, [1] a vertical vector difference of 2 or 3, [2] two fields of one
// frame. The last needs ref_frame, which maps a reference identity to its frame.
extern long field_rule_lines[3];
extern const std::vector<int>* ref_frame;

// Lines of MBAFF frames on the edges that only MBAFF has: [0] left edges between a frame and
// a field pair, [1] top edges of a frame macroblock under a field pair (two field edges),
// [2] top edges of a field macroblock under a frame pair, [3] top edges between field pairs.
extern long mbaff_lines[4];

// Deblocks a whole frame, field or MBAFF picture in place.
void filter_picture(Picture& pic);

}  // namespace dbf
