#pragma once
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "hv_bitreader.h"
#include "hv_job.h"
#include "hv_syntax.h"

namespace hv {

struct OutputPicture {
  int dpb = 0;
  int poc = 0;
  int width_mbs = 0, height_mbs = 0;
  int crop_x = 0, crop_y = 0, crop_width = 0, crop_height = 0;
  int chroma = 1;
  bool fields_missing[2] = {false, false};  // unpaired field
};

struct DriverEvent {
  enum Kind { DECODE, OUTPUT } kind = DECODE;
  PictureJob job;
  OutputPicture out;
};

class H264Driver {
 public:
  H264Driver();
  void push_nal(const MemReader& mem, const NalUnit& nal);
  // finishes the current picture and outputs every stored one
  void flush();

  // A DECODE event must be carried out before any later event.
  std::deque<DriverEvent> events;
  std::vector<std::string> log;
  int dpb_frames() const { return dpb_size_; }

  const Sps* sps_table() const { return sps_; }
  const Pps* pps_table() const { return pps_; }

 private:
  struct FrameStore {
    bool in_use = false;
    int slot = 0;
    int frame_num = 0;
    int frame_num_wrap = 0;
    int long_term_frame_idx = 0;
    int ref[2] = {0, 0};  // per field 0 unused, 1 short-term, 2 long-term
    bool decoded[2] = {false, false};
    int poc[2] = {0, 0};
    bool output_needed = false;
    bool non_existing = false;
    bool is_ref() const { return ref[0] || ref[1]; }
    int frame_poc() const {
      if (decoded[0] && decoded[1]) return poc[0] < poc[1] ? poc[0] : poc[1];
      return decoded[0] ? poc[0] : poc[1];
    }
  };
  // a frame or one field of a frame store
  struct PicRef {
    int fs = -1;
    int parity = 0;  // 0 frame, 1 top, 2 bottom
  };

  void handle_slice(const MemReader& mem, const NalUnit& nal);
  void start_picture(const SliceHeader& sh);
  void finish_picture();
  void compute_poc(const SliceHeader& sh);
  void handle_frame_num_gap(const SliceHeader& sh);
  void build_ref_lists(const SliceHeader& sh, JobSlice& js);
  void mark_current();
  void sliding_window();
  void store_current();
  void bump();
  void output_fs(int i);
  void remove_unused();
  int free_slot() const;
  int pic_num(const FrameStore& f, int parity) const;
  int long_term_pic_num(const FrameStore& f, int parity) const;
  bool field_is_ref(const FrameStore& f, int parity, int kind) const;
  RefEntry make_entry(const PicRef& r) const;
  void set_field_ref(FrameStore& f, int parity, int val);

  Sps sps_[32];
  Pps pps_[256];
  int active_sps_ = -1;
  int dpb_size_ = 16;

  // current picture
  bool have_cur_ = false;
  SliceHeader cur_sh_;  // of the first slice
  SliceHeader last_sh_;
  Sps cur_sps_;
  Pps cur_pps_;
  PictureJob cur_job_;
  int cur_fs_ = -1;
  bool cur_second_field_ = false;
  int cur_parity_ = 0;  // 0 frame, 1 top, 2 bottom
  int cur_poc_[2] = {0, 0};
  bool cur_mmco5_ = false;

  // previous picture state
  int prev_poc_msb_ = 0, prev_poc_lsb_ = 0;
  int prev_frame_num_offset_ = 0, prev_frame_num_ = 0;
  int prev_ref_frame_num_ = 0;
  bool prev_pic_was_field_ = false;
  int prev_pic_parity_ = 0;
  int prev_pic_fs_ = -1;
  int prev_pic_ref_ = 0;
  bool prev_pic_idr_ = false;
  int prev_pic_frame_num_ = -1;
  int max_long_term_frame_idx_ = -1;  // -1 for no long-term frame indices
  uint32_t seq_ = 0;

  std::vector<FrameStore> fs_;  // 17 frame stores
};

}  // namespace hv
