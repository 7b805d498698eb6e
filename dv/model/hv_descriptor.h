#pragma once
#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "hv_bitreader.h"
#include "hv_job.h"

namespace hv {

class H264Model;

enum Status {
  STATUS_OK = 0,
  STATUS_CONCEALED = 1,
  STATUS_ABORTED = 2,
  STATUS_DESC_ERROR = 3,
  STATUS_AXI_ERROR = 4,
  STATUS_UNSUPPORTED = 5,
  STATUS_FENCE_ERROR = 6
};

enum { DESC_BYTES = 256, SLICE_ENTRY_BYTES = 32, SCALING_TABLE_BYTES = 256, REF_TABLE_BYTES = 2048 };

// sparse memory, unwritten bytes read as zero
class MemImage : public MemReader {
 public:
  void write(uint64_t addr, const uint8_t* p, size_t n);
  void write(uint64_t addr, const std::vector<uint8_t>& v) { write(addr, v.data(), v.size()); }
  void write32(uint64_t addr, uint32_t v);
  uint32_t read32(uint64_t addr) const;
  uint8_t read8(uint64_t addr) const override;
  size_t bytes() const { return pages_.size() * kPage; }

 private:
  static const uint64_t kPage = 4096;
  std::map<uint64_t, std::vector<uint8_t>> pages_;
  mutable uint64_t last_key_ = ~0ull;
  mutable const std::vector<uint8_t>* last_page_ = nullptr;
};

// top inside [top_lo, top_hi), base elsewhere
class LayeredMem : public MemReader {
 public:
  LayeredMem(const MemReader& base, const MemImage& top, uint64_t top_lo, uint64_t top_hi)
      : base_(base), top_(top), lo_(top_lo), hi_(top_hi) {}
  uint8_t read8(uint64_t a) const override { return (a >= lo_ && a < hi_) ? top_.read8(a) : base_.read8(a); }

 private:
  const MemReader& base_;
  const MemImage& top_;
  uint64_t lo_, hi_;
};

// stream registers
struct StreamConfig {
  int std = 0;
  int out_fmt = 0;  // 0 tiled, 1 NV12
  bool interlaced = false;
  int n_dpb = 17;
  int width_mbs = 256;
  int height_mbs = 256;
};

std::vector<uint8_t> descriptor_bytes(const PictureJob& job);

// D_COLOC from RefPicList1[0] of the picture's B slices, zero without B
// slices. Returns false when two B slices name different pictures, which
// the descriptor cannot carry; the word then holds the first one.
bool colocated_word(const PictureJob& job, uint32_t& word);

std::vector<uint8_t> slice_entry_bytes(const JobSlice& s);
std::vector<uint8_t> scaling_table_bytes(const PictureJob& job);
std::vector<uint8_t> ref_table_bytes(const PictureJob& job, const JobSlice& s);

// Writes the descriptor at desc_addr and the tables and slice list from
// area_addr on, sets the addresses in job and returns the first free address.
uint64_t serialise_job(PictureJob& job, MemImage& mem, uint64_t desc_addr, uint64_t area_addr);

// Returns STATUS_OK, STATUS_DESC_ERROR or STATUS_UNSUPPORTED with the reason
// in err. The job is filled as far as it could be read. A CABAC descriptor
// is UNSUPPORTED unless cabac is set, and a field or MBAFF descriptor unless
// interlaced is set.
int read_job(const MemReader& mem, uint64_t desc_addr, const StreamConfig& sc, PictureJob& job, std::string& err,
             bool cabac = false, bool interlaced = false);

struct Completion {
  uint32_t seq = 0;
  int mbs = 0;
  int concealed = 0;
  int status = STATUS_OK;
  std::vector<std::string> errors;
};

// The completion of a picture whose descriptor, slice-list or table read before
// its start gets an AXI error, from the completion of its decode. The picture
// never starts, so it reports no macroblock. DESC_ERROR and UNSUPPORTED of a
// descriptor that was read rank above AXI_ERROR and stay, while a descriptor
// that was never read completes with AXI_ERROR.
Completion read_error_before_start(const Completion& decoded, bool descriptor_lost);

struct OutputConfig {
  uint64_t dpb_base[17] = {};
  bool write_dpb = false;
};

// One picture from its descriptor, as the hardware decodes it. With out
// given, the picture is written there as well (NV12 output and, with
// oc->write_dpb, the tiled DPB buffer).
Completion hw_decode_picture(H264Model& model, const MemReader& mem, uint64_t desc_addr, const StreamConfig& sc,
                             MemImage* out = nullptr, const OutputConfig* oc = nullptr, PictureJob* job_out = nullptr);

// The picture's own width gives the macroblock index, the stream size the
// plane offsets.
// parity 1 or 2 writes the rows of a top or bottom field picture only.
void write_tiled(const struct Frame& f, int width_mbs, int height_mbs, int stream_w, int stream_h, bool interlaced,
                 MemImage& mem, uint64_t base, int parity = 0);
void write_nv12(const struct Frame& f, int crop_x, int crop_y, int crop_w, int crop_h, uint32_t pitch, MemImage& mem,
                uint64_t luma, uint64_t chroma, int parity = 0);
uint64_t dpb_buffer_bytes(int stream_w, int stream_h);


namespace mpeg2 {
struct Job;
class Model;
}

// MPEG-2 pictures: the descriptor, the one slice entry (first macroblock 0,
// E_SLICE[7:2] the initial quantiser) and the 128-byte D_QUANT table
std::vector<uint8_t> mpeg2_descriptor_bytes(const mpeg2::Job& job);
std::vector<uint8_t> mpeg2_slice_entry_bytes(const mpeg2::Job& job);
std::vector<uint8_t> mpeg2_quant_table_bytes(const mpeg2::Job& job);
uint64_t serialise_mpeg2_job(mpeg2::Job& job, MemImage& mem, uint64_t desc_addr, uint64_t area_addr);

// Returns STATUS_OK, or STATUS_DESC_ERROR or STATUS_UNSUPPORTED (a D picture)
// with the reason in err.
int read_mpeg2_job(const MemReader& mem, uint64_t desc_addr, const StreamConfig& sc, mpeg2::Job& job,
                   std::string& err);

// One MPEG-2 picture from its descriptor, as the hardware decodes it, with
// the output written into out as hw_decode_picture writes it. A forward or
// backward reference not below N_DPB is served samples of 128 and completes
// the picture with FENCE_ERROR.
Completion hw_decode_mpeg2_picture(mpeg2::Model& model, const MemReader& mem, uint64_t desc_addr,
                                   const StreamConfig& sc, MemImage* out = nullptr,
                                   const OutputConfig* oc = nullptr, mpeg2::Job* job_out = nullptr);

}  // namespace hv
