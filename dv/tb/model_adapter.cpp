#include "model_adapter.h"

#include "hv_regs.h"

namespace tb {

void serialise_job(hv::PictureJob& job, const JobPlacement& place, SerialisedJob& out) {
  out = SerialisedJob();
  uint64_t lo = ~0ull, hi = 0;
  for (const auto& s : job.slices) {
    lo = std::min(lo, s.nal_addr ? s.nal_addr : s.data_addr);
    hi = std::max(hi, s.end_addr);
  }
  job.bs_addr = job.slices.empty() ? 0 : lo;
  job.bs_len = job.slices.empty() ? 0 : static_cast<uint32_t>(hi - lo);
  job.bs_bit = 0;
  job.slice_list_addr = place.slice_list;
  job.scaling_addr = job.scaling_flat() ? 0 : place.scaling;
  if (job.scaling_addr) out.scaling = hv::scaling_table_bytes(job);
  job.out_luma = place.nv12 ? place.out_luma : 0;
  job.out_chroma = place.nv12 ? place.out_chroma : 0;
  job.out_pitch = place.nv12 ? place.out_pitch : 0;
  uint64_t table = place.ref_tables;
  for (auto& s : job.slices) {
    if (s.slice_type == hv::SLICE_I) {
      s.ref_table = 0;
    } else {
      s.ref_table = table;
      auto t = hv::ref_table_bytes(job, s);
      out.ref_tables.insert(out.ref_tables.end(), t.begin(), t.end());
      table += HV_REF_TABLE_BYTES;
    }
    auto e = hv::slice_entry_bytes(s);
    out.slice_list.insert(out.slice_list.end(), e.begin(), e.end());
  }
  out.desc = hv::descriptor_bytes(job);
}

}  // namespace tb
