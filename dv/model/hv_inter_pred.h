#pragma once
#include <cstdint>

namespace hv {

// rect starts two samples left of (above) the integer position and is w + 5
// wide (h + 5 high) when frac_x (frac_y) is not zero, otherwise w wide (h high)
void pred_luma_rect(const uint8_t* rect, int stride, int w, int h, int frac_x, int frac_y, uint8_t* out);

// Cb and Cr interleaved, stride in bytes, w and h in chroma samples, phases in
// eighths, one pair wider (one row higher) when frac_x (frac_y) is not zero
void pred_chroma_rect(const uint8_t* rect_interleaved, int stride, int w, int h, int frac_x, int frac_y,
                      uint8_t* out_cb, uint8_t* out_cr);

// offsets already scaled for 8-bit samples
struct PredWeights {
  bool weighted;
  int log_wd;
  int w0, w1, o0, o1;
};

void weight_samples(const uint8_t* p0, const uint8_t* p1, int n, bool use_l0, bool use_l1, const PredWeights& wt,
                    uint8_t* out);

}  // namespace hv
