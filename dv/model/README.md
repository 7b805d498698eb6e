# Hahndorf-VDEC H.264 reference model

C++17, standard library only. It is both the driver-side stream parser
(NAL units to picture jobs) and the transaction-level reference model of
the decoder (picture job plus bitstream memory to macroblock records and
pictures). It is written from ITU-T H.264 and `doc/interface.rst` /
`doc/microarch.rst`; RTL bodies are not used.

## Build and run

    dv/model/build.sh                      # -> build/model/{libhv_model.a,hv_model,hv_gen_pcm,hv_model_selftest}
    build/model/hv_model [-v] [-j] [--direct] [--epb-fresh] [--mb-dump file] in.264 out.yuv
    build/model/hv_model_selftest clip.264...          # descriptor round trip of every job
    dv/model/run_intra_clips.sh [list] [name-filter]    # ffmpeg comparison

`hv_model` decodes an Annex B stream to yuv420p in output (bumping) order,
cropped, monochrome with chroma 128. Every picture is serialised into a
descriptor, slice list and tables in memory and decoded from there with
`hw_decode_picture` (the hardware's function); pictures the hardware would
reject (DESC_ERROR, UNSUPPORTED) or that the descriptor cannot express
(lossless transform bypass) are then decoded from the job directly.
`-j` prints each job, `-v` per-picture results and output POCs,
`--mb-dump` one line per macroblock, `--epb-fresh` starts each slice's
emulation prevention state at zero (see open questions).

`run_intra_clips.sh` reads a clip list (default
`dv/tests/cases/model_intra_clips.txt`; `dv/tests/cases/intra_clips.txt`
has the same format), makes each clip with ffmpeg/libx264 (or with
`hv_gen_pcm` for I_PCM and field-picture streams that x264 cannot make),
decodes it with ffmpeg and `hv_model` and compares byte for byte. It ends
with `N passed, M failed` and exits non-zero on a failure. Clips go to
`build/model/clips/`.

## Files

| file | contents |
| --- | --- |
| `hv_bitreader.h` | `MemReader`, `SpanMem`, `BitReader` (emulation prevention removal on the fly, u/ue/se/te, more_rbsp_data, positions as stored) |
| `hv_tables.{h,cpp}` | scans, default scaling lists, CBP mapping, chroma QP, alpha/beta/tC0, normAdjust, CAVLC code tables and readers |
| `hv_syntax.{h,cpp}` | Annex B split, SPS (VUI/HRD, scaling lists with fall-back A), PPS (fall-back B), full slice header |
| `hv_job.h` | `PictureJob` (pic_cfg_t + tables), `JobSlice` (slice_cfg_t + reference table), `RefEntry`, `WeightEntry` |
| `hv_driver.{h,cpp}` | `H264Driver`: picture boundaries, POC types 0/1/2, frame_num gaps, DPB slots, marking (sliding window, MMCO 1-6), RefPicList0/1 init and modification for P/B frames and fields, bumping output |
| `hv_model.{h,cpp}` | `H264Model`: macroblock decoding, reconstruction, concealment, loop filter |
| `hv_descriptor.{h,cpp}` | interface.rst byte formats, `serialise_job`, `read_job` (validation), `hw_decode_picture`, tiled/NV12 writers, `MemImage` |
| `hv_model_main.cpp` | the CLI |
| `hv_gen_pcm.cpp` | test stream generator (I_PCM, Intra16x16, Intra4x4/8x8 with levels at random scan positions, PAFF field pairs) |
| `hv_model_selftest.cpp` | job -> bytes -> job round trip check |
| `run_intra_clips.sh`, `build.sh` | scripts |

## API for a harness

```c++
#include "hv_driver.h"      // H264Driver, DriverEvent, OutputPicture
#include "hv_model.h"       // H264Model, MbRecord, Frame, PictureResult
#include "hv_descriptor.h"  // serialise_job, read_job, hw_decode_picture, MemImage

std::vector<hv::NalUnit> hv::split_annexb(const uint8_t* data, size_t size, uint64_t base_addr);

hv::H264Driver drv;
drv.push_nal(const hv::MemReader& mem, const hv::NalUnit& nal);   // queue events
drv.flush();                                                       // end of stream
std::deque<hv::DriverEvent> drv.events;   // DECODE {PictureJob job} / OUTPUT {OutputPicture out}, in order
std::vector<std::string> drv.log;         // driver warnings

// descriptor, slice list, scaling table, reference tables (interface.rst)
uint64_t hv::serialise_job(hv::PictureJob& job, hv::MemImage& mem, uint64_t desc_addr, uint64_t area_addr);
std::vector<uint8_t> hv::descriptor_bytes(const PictureJob&), slice_entry_bytes(const JobSlice&),
                     scaling_table_bytes(const PictureJob&), ref_table_bytes(const PictureJob&, const JobSlice&);
int hv::read_job(const MemReader& mem, uint64_t desc_addr, const StreamConfig& sc, PictureJob& job, std::string& err);
                     // -> STATUS_OK / STATUS_DESC_ERROR / STATUS_UNSUPPORTED

hv::H264Model model;
model.options;                       // max_ue_leading_zeros (15), conceal_any_slice, epb_state_from_memory
model.on_mb = [](const hv::MbRecord& m) {...};   // every macroblock in decoding order, before the loop filter
hv::PictureResult r = model.decode_picture(const PictureJob& job, const MemReader& mem);
hv::Completion c = hv::hw_decode_picture(model, mem, desc_addr, stream_cfg, &out_mem, &out_cfg);
                     // status/mbs/concealed as the completion record; writes tiled DPB / NV12 into out_mem
model.records();     // std::vector<MbRecord>, index mbAddr
model.unfiltered();  // picture before the loop filter (a field picture alone)
model.filtered();    // after the loop filter
model.dpb(i);        // DPB frame i (0..16) after the picture was stored

void hv::write_tiled(const Frame&, int width_mbs, int height_mbs, int stream_w, int stream_h, bool interlaced,
                     MemImage&, uint64_t base);   // DPB buffer layout of interface.rst
void hv::write_nv12(const Frame&, int crop_x, int crop_y, int crop_w, int crop_h, uint32_t pitch,
                    MemImage&, uint64_t luma, uint64_t chroma);
std::string hv::format_mb(const MbRecord&);
```

`MbRecord` mirrors `mb_info_t` and the data blocks of `doc/microarch.rst`:
`kind` (mb_kind_e), `mb_type`, `transform_8x8`, `i16_mode`,
`intra_modes[16]` (Intra4x4PredMode per luma4x4BlkIdx, Intra8x8PredMode
repeated; 2 for other kinds), `chroma_mode`, `cbp`, `mb_qp_delta`, `qp_y`
(running QPY for I_PCM), `qp_c[2]`, TotalCoeff per block (`total_luma[16]`,
`total_luma_dc`, `total_cdc[2]`, `total_cac[2][4]`; 16 for I_PCM), the
non-zero flags (`luma_nz`: AC or 4x4 levels, OR over an 8x8 block;
`luma_dc_nz`, `chroma_dc_nz`, `cb_ac_nz`, `cr_ac_nz`), deblocking
controls, `coef[27][16]` (levels in raster order per block, block indices
of mb_syn_t, I_PCM samples in blocks 0-15 and 19-26), `res[24][16]`
(residual saturated to [-256, 255]), `pix[24][16]` (reconstruction before
the loop filter), and `coef_sent` / `res_sent` masks (coded blocks /
blocks with a non-zero residual input; compare values, not masks).

## Coverage today

Decoded exactly: I slices with CAVLC in frame and field pictures (4:2:0 and
monochrome, 8-bit): every I mb_type incl. I_PCM, transform_size_8x8_flag,
Intra4x4/8x8/16x16/chroma prediction with all availability rules,
constrained_intra_pred, CBP incl. monochrome mapping, mb_qp_delta wrap,
CAVLC with nC from neighbours and the 8x8 interleave, scaling matrices,
both chroma QP offsets, all inverse transforms, transform bypass
(lossless), loop filter with idc 0/1/2, offsets, per-component chroma QP,
8x8 internal edge skipping, field-picture bS 3 on horizontal MB edges.
Concealment as interface.rst says (intra DC from decoded neighbours of any
slice, or copy of the concealment reference).

Not yet: P/B macroblocks (slices are concealed as the hardware does),
CABAC, MBAFF, 4:2:2/4:4:4, bit depth > 8, the parse stage's cycle limit.
