#pragma once
#include <cstdint>
#include <vector>

#include "hv_descriptor.h"
#include "hv_job.h"

namespace tb {

// where the harness placed a picture's side buffers
struct JobPlacement {
  uint64_t slice_list = 0;
  uint64_t scaling = 0;
  uint64_t ref_tables = 0;
  bool nv12 = false;
  uint64_t out_luma = 0;
  uint64_t out_chroma = 0;
  uint32_t out_pitch = 0;
};

struct SerialisedJob {
  std::vector<uint8_t> desc;
  std::vector<uint8_t> slice_list;
  std::vector<uint8_t> scaling;
  std::vector<uint8_t> ref_tables;
};

// descriptor, slice list and tables of a job at the given places, built with the model library's formats
void serialise_job(hv::PictureJob& job, const JobPlacement& place, SerialisedJob& out);

}  // namespace tb
