#pragma once
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "hv_model.h"

namespace hv::mpeg2 {
struct Job;
struct MbInfo;
}  // namespace hv::mpeg2

namespace tb {

// MPEG-2 syntax of one vld->itq record as the reference model decoded it,
// each field compared only where the record table of the microarchitecture
// gives it a value
struct Mpeg2Syntax {
  bool concealed = false;
  bool skipped = false;
  bool first_in_slice = false;
  bool dct_field = false;
  bool check_partition = false;
  int partition = 0;
  int sub_type = 0;
  int ref_idx[2][4] = {};
  bool ref_coded[2][4] = {};
  int mvd[2][3][2] = {};
  bool mvd_coded[2][3] = {};
};

// inter syntax seen on the vld->itq link
struct InterSeen {
  int partition = 0;
  int sub_type = 0;
  int ref_idx[2][4] = {};
  int mvd[2][3][2] = {};
};

// the syntax of each macroblock of a decoded MPEG-2 picture, from the model's records and syntax
std::vector<Mpeg2Syntax> mpeg2_expected_syntax(const hv::mpeg2::Job& job, const std::vector<hv::MbRecord>& records,
                                               const std::vector<hv::mpeg2::MbInfo>& info);

// what the reference model says about one submitted picture
struct ExpectedPic {
  int stream = 0;
  uint32_t seq = 0;
  int picture = 0;
  bool check_mbs = true;
  bool check_pixels = true;
  int chroma = 1;
  std::vector<hv::MbRecord> mbs;
  hv::Frame frame;
  int width_mbs = 0;
  int height_mbs = 0;
  int pic_mbs = 0;
  // field-separated tiles, and 1 or 2 for a top or bottom field picture
  bool interlaced = false;
  int parity = 0;
  bool mbaff = false;
  int stream_w = 0;
  int stream_h = 0;
  bool tiled = true;
  uint64_t dpb_base = 0;
  bool nv12 = false;
  uint64_t out_luma = 0;
  uint64_t out_chroma = 0;
  uint32_t pitch = 0;
  int crop_x = 0;
  int crop_y = 0;
  int crop_w = 0;
  int crop_h = 0;
  // JPEG raster output at the picture's own sampling, records per MCU
  bool jpeg = false;
  uint64_t seed = 0;
  int sampling = 0;
  int luma_blocks = 0;
  int chroma_rows = 0;
  int chroma_width = 0;
  // MPEG-2 records, with the syntax of each beside it
  bool mpeg2 = false;
  std::vector<Mpeg2Syntax> syntax;

  // expected output byte at an address, with the macroblock it belongs to
  bool expected_byte(uint64_t addr, uint8_t& value, int& mb_x, int& mb_y, std::string& where) const;
};

// Differing samples per plane with the first few of each, so that a pixel
// failure shows how far it reaches in one line per plane. The plane is the
// start of an expected_byte place ("tiled luma", "nv12 cb", "jpeg cr").
class SampleDiffs {
 public:
  static constexpr size_t kShown = 4;
  void add(const std::string& place, int mb_x, int mb_y, bool mcu, int expected, int seen);
  // samples of a plane that match, counted by the caller
  void matched(const std::string& plane, uint64_t samples);
  uint64_t differ() const;
  // the first differing sample as "mb (x, y) PLACE: expected E seen S"
  const std::string& first() const { return first_; }
  // "PLANE: N of M samples differ: SAMPLE; SAMPLE" for each plane with a difference
  std::vector<std::string> lines() const;

 private:
  struct Plane {
    std::string name;
    uint64_t checked = 0;
    uint64_t differ = 0;
    std::vector<std::string> shown;
  };
  Plane* find(const std::string& name);
  std::vector<Plane> planes_;
  std::string first_;
};

// compares the transfers seen at the unit boundaries with the reference model, macroblock by macroblock
class MbChecker {
 public:
  enum { LINK_VLD_ITQ = 0, LINK_ITQ_IPRED = 1, LINK_IPRED_DBF = 2, NUM_LINKS = 3 };

  void expect(std::shared_ptr<ExpectedPic> pic);
  // after a hardware reset nothing in flight survives
  void reset_transfers();
  void pic_start(uint32_t stream, uint32_t seq, uint32_t mbs);
  void block(int link, uint32_t blk, const int16_t values[16]);
  void inter(int link, const InterSeen& seen);
  void record(int link, uint32_t stream, uint32_t seq, const hv::MbRecord& seen, uint32_t sent, uint32_t flags);
  void wr_req(uint32_t stream, uint32_t seq, uint64_t addr, uint32_t len);
  void wr_beat(const uint8_t data[16], uint32_t strb, bool last);
  // record counts of a completed picture
  void picture_done(uint32_t stream, uint32_t seq, bool aborted);

  // a simulator built without the monitors sees no records, so a picture's counts are not compared
  bool monitors = true;

  bool failed() const { return mismatches_ > 0; }
  uint64_t mismatches() const { return mismatches_; }
  const std::string& first() const { return first_; }
  uint64_t records_checked() const { return records_checked_; }
  uint64_t blocks_checked() const { return blocks_checked_; }
  uint64_t bytes_checked() const { return bytes_checked_; }
  uint64_t unchecked_records() const { return unchecked_records_; }
  bool log_all = false;
  // prints every record as it passes, to place a failure the checker cannot see
  bool trace = false;

 private:
  struct Link {
    int stream = -1;
    uint32_t seq = 0;
    int count = 0;
    std::map<uint32_t, std::vector<int16_t>> blocks;
    bool has_inter = false;
    InterSeen inter;
  };
  struct WrReq {
    uint32_t stream;
    uint32_t seq;
    uint64_t addr;
    int beats;
    int done;
  };

  ExpectedPic* find(uint32_t stream, uint32_t seq);
  void mismatch(const ExpectedPic* pic, int mb_x, int mb_y, const std::string& field, long long expected,
                long long seen);
  void note(const std::string& text);
  void compare_mpeg2(const ExpectedPic* pic, int index, const hv::MbRecord& want, const hv::MbRecord& seen, uint32_t sent,
                     uint32_t flags, const Link& link_state, int link);

  std::map<std::pair<uint32_t, uint32_t>, std::shared_ptr<ExpectedPic>> pics_;
  std::map<std::pair<uint32_t, uint32_t>, SampleDiffs> write_diffs_;
  Link links_[NUM_LINKS];
  std::deque<WrReq> wr_reqs_;
  uint64_t mismatches_ = 0;
  std::string first_;
  uint64_t records_checked_ = 0;
  uint64_t blocks_checked_ = 0;
  uint64_t bytes_checked_ = 0;
  uint64_t unchecked_records_ = 0;
  int printed_ = 0;
};

extern MbChecker* g_checker;
// monitor calls are ignored until the first edge after reset, the flops are random before it
extern bool g_monitors_live;

}  // namespace tb
