#pragma once
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "hv_bitreader.h"
#include "hv_model.h"

namespace hv::mpeg2 {

// mb_kind_e of hv_pkg for an intra macroblock of MPEG-2, MPEG-4 and JPEG
constexpr int MB_INTRA_DCT = 9;

enum PictureCodingType { CODING_I = 1, CODING_P = 2, CODING_B = 3, CODING_D = 4 };

// picture_structure as coded
enum { CODED_TOP = 1, CODED_BOTTOM = 2, CODED_FRAME = 3 };

// frame_motion_type and field_motion_type as coded
enum { MOTION_NONE = 0, MOTION_FIELD = 1, MOTION_FRAME = 2, MOTION_16X8 = 2, MOTION_DUAL_PRIME = 3 };

// default intra matrix and the scans, raster positions by scan index
extern const uint8_t kDefaultIntraMatrix[64];
extern const uint8_t kScan[2][64];

// variable length code tables of ITU-T H.262 Annex B
struct VlcEntry {
  const char* code;
  int value;
  int extra;  // level of the coefficient tables
};
struct VlcTable {
  const VlcEntry* entries;
  int count;
};
enum {
  VLC_ADDRESS_INCREMENT,
  VLC_MB_TYPE_I,
  VLC_MB_TYPE_P,
  VLC_MB_TYPE_B,
  VLC_CODED_BLOCK_PATTERN,
  VLC_MOTION_CODE,
  VLC_DMVECTOR,
  VLC_DC_SIZE_LUMA,
  VLC_DC_SIZE_CHROMA,
  VLC_COEF_ZERO,
  VLC_COEF_ONE,
  NUM_VLC_TABLES
};
const VlcTable& vlc_table(int which);

// special values of the coefficient tables and the address increment table
enum { VLC_EOB = -1, VLC_ESCAPE = -2, VLC_STUFFING = -3, VLC_ADDRESS_ESCAPE = -4 };
// macroblock_type flags
enum { MBT_QUANT = 16, MBT_FORWARD = 8, MBT_BACKWARD = 4, MBT_PATTERN = 2, MBT_INTRA = 1 };

// checks every table for prefix-free codes and their Kraft sums, false with a reason
bool check_tables(std::string& error);

struct SequenceInfo {
  bool valid = false;
  int horizontal_size = 0, vertical_size = 0;
  int aspect_ratio = 0, frame_rate_code = 0;
  uint32_t bit_rate = 0;
  int vbv_buffer_size = 0;
  bool progressive_sequence = true;
  int chroma_format = 1;
  int profile_and_level = 0;
  bool extension = false;
  uint8_t intra_matrix[64];      // raster order
  uint8_t non_intra_matrix[64];  // raster order
  int width_mbs() const { return (horizontal_size + 15) / 16; }
  int height_mbs() const { return progressive_sequence ? (vertical_size + 15) / 16 : 2 * ((vertical_size + 31) / 32); }
};

struct PictureHeader {
  int temporal_reference = 0;
  int picture_coding_type = CODING_I;
  int f_code[2][2] = {{15, 15}, {15, 15}};
  int intra_dc_precision = 0;
  int picture_structure = CODED_FRAME;
  bool top_field_first = false;
  bool frame_pred_frame_dct = true;
  bool concealment_motion_vectors = false;
  bool q_scale_type = false;
  bool intra_vlc_format = false;
  bool alternate_scan = false;
  bool repeat_first_field = false;
  bool progressive_frame = true;
  bool coding_extension = false;
};

// one picture as its descriptor carries it, with the slice entry covering the picture data
struct Job {
  int stream = 0;
  uint32_t seq = 0;
  int width_mbs = 0;
  int height_mbs = 0;  // of the frame, also for a field
  int structure = PIC_FRAME;
  bool interlaced = false;
  bool reference = false;
  int target_dpb = 0;
  bool conceal_ref_valid = false;
  int conceal_ref_dpb = 0;
  int crop_x = 0, crop_y = 0, crop_width = 0, crop_height = 0;

  // D_STD0
  int picture_coding_type = CODING_I;
  int intra_dc_precision = 0;
  bool q_scale_type = false;
  bool alternate_scan = false;
  bool intra_vlc_format = false;
  bool frame_pred_frame_dct = true;
  bool concealment_motion_vectors = false;
  bool top_field_first = false;
  int f_code[2][2] = {{15, 15}, {15, 15}};

  // D_REFS
  int forward_dpb = 0;
  int backward_dpb = 0;

  // intra then non-intra matrix, raster order
  uint8_t quant[128];

  // DPB entries of the stream, a reference at or above reads samples of 128
  int n_dpb = 17;

  // the second field of a frame whose first field is a reference, so that a
  // field of the other parity is read from target_dpb
  bool second_field = false;

  // bitstream and the one slice entry
  uint64_t bs_addr = 0;
  uint32_t bs_len = 0;
  uint64_t data_addr = 0;
  uint64_t end_addr = 0;
  int initial_quant = 1;

  // placement
  uint64_t slice_list_addr = 0;
  uint64_t quant_addr = 0;
  uint64_t out_luma = 0, out_chroma = 0;
  uint32_t out_pitch = 0;

  // driver side only: the DPB frame that is output once this picture is decoded, or -1
  int temporal_reference = 0;
  int output_after = -1;

  bool field() const { return structure == PIC_TOP || structure == PIC_BOTTOM; }
  bool bottom() const { return structure == PIC_BOTTOM; }
  int pic_mbs() const { return field() ? width_mbs * height_mbs / 2 : width_mbs * height_mbs; }
};

// MPEG-2 syntax of one macroblock beside its MbRecord
struct MbInfo {
  int addr = 0;
  int macroblock_type = 0;  // MBT_* flags
  bool skipped = false;
  bool concealed = false;
  int motion_type = MOTION_NONE;
  bool dct_type = false;
  int quantiser_scale_code = 0;
  int coded_block_pattern = 0;
  // vector[r][s][t] in half samples, vertical in field lines for field prediction
  int vector[2][2][2] = {};
  int field_select[2][2] = {};
  // the coded difference of each vector component before prediction and range wrap
  int delta[2][2][2] = {};
  int dmvector[2] = {};
  // the opposite-parity vectors of dual prime, [0] for the top field lines of a
  // frame picture or the field itself, [1] for the bottom field lines
  int dual_prime[2][2] = {};
  int16_t level[6][64] = {};  // natural order, intra DC as dc_dct_pred plus the differential
  // prediction of an inter or copy-concealed macroblock in raster order, for the unit benches
  uint8_t pred_luma[256] = {}, pred_cb[64] = {}, pred_cr[64] = {};
};

struct Mpeg2Result {
  int mbs = 0;
  int concealed = 0;
  bool parse_error = false;
  // a prediction read a DPB index not below N_DPB and was served samples of 128
  bool fence = false;
  int slices = 0;
  int skipped_slices = 0;
  std::vector<std::string> errors;
};

class Model {
 public:
  Model();
  // every macroblock in decoding order, once it is reconstructed or concealed
  std::function<void(const MbRecord&)> on_mb;

  // The picture goes into DPB frame job.target_dpb, a field into its rows of that frame.
  Mpeg2Result decode_picture(const Job& job, const MemReader& mem);

  // last picture in decoding order, indexed by macroblock address
  const std::vector<MbRecord>& records() const { return records_; }
  const std::vector<MbInfo>& info() const { return info_; }
  Frame& dpb(int i) { return dpb_[i]; }
  const Frame& dpb(int i) const { return dpb_[i]; }

 private:
  struct SliceState;
  class Bits;

  bool decode_slice(Bits& bits, int code, int& last_mb, Mpeg2Result& result, std::string& error);
  bool decode_macroblock(Bits& bits, SliceState& slice, int addr, std::string& error);
  bool read_block(Bits& bits, SliceState& slice, int block, bool intra, int16_t* level, std::string& error);
  bool read_motion_vectors(Bits& bits, SliceState& slice, MbInfo& info, int s, int count, bool field_format,
                           bool dual_prime, std::string& error);
  void skip_macroblock(SliceState& slice, int addr);
  void predict(const MbInfo& info, uint8_t luma[256], uint8_t cb[64], uint8_t cr[64]);
  void predict_field(const Frame& ref, int ref_parity, int vx, int vy, int x0, int y0, int w, int h, uint8_t luma[256],
                     uint8_t cb[64], uint8_t cr[64], int row0, int step);
  const Frame& reference_frame(int dpb);
  void reconstruct(MbRecord& record, MbInfo& info);
  void conceal(int addr, int slice_num);
  void finish_record(MbRecord& record, const uint8_t luma[256], const uint8_t cb[64], const uint8_t cr[64]);

  uint8_t& sample(int plane, int x, int y);
  int picture_row(int y) const { return field_ ? 2 * y + (bottom_ ? 1 : 0) : y; }

  const Job* job_ = nullptr;
  bool field_ = false, bottom_ = false;
  int width_mbs_ = 0, rows_ = 0, pic_mbs_ = 0;
  int slice_num_ = 0;
  bool fence_ = false;
  // the last slice ended with an error, so the macroblocks up to the next one are its own
  bool previous_failed_ = false;
  uint8_t quant_table_[256] = {};
  std::vector<MbRecord> records_;
  std::vector<MbInfo> info_;
  Frame dpb_[17];
  Frame gray_;
};

// start codes of a byte stream
struct StartCode {
  uint64_t pos = 0;  // address of the first 00 byte
  int code = 0;
};
std::vector<StartCode> find_start_codes(const uint8_t* data, size_t size, uint64_t base);

// sequence and picture headers of a stream held at address base, jobs in
// decoding order with DPB buffers and references assigned, and the display order
class Driver {
 public:
  bool parse(const uint8_t* data, size_t size, uint64_t base, std::string& error);
  SequenceInfo sequence;
  std::vector<Job> jobs;
  std::vector<PictureHeader> headers;
  // the DPB frame output at the end of the stream, or -1
  int final_output = -1;
  std::vector<std::string> log;
};

}  // namespace hv::mpeg2
