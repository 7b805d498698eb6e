# H.264 reference model

The reference model is written in C++17 with the standard library only. It
contains the driver-side stream parser, which turns an Annex B stream into
picture jobs, and a transaction-level model of the decoder, which decodes a
picture job and the bitstream in memory into macroblock records and
pictures. It is written from ITU-T H.264, the Interface Specification and
the Microarchitecture document. The RTL is not used as a reference.

## Decoding flow

`H264Driver` takes NAL units in stream order. It parses the parameter sets
and slice headers, finds picture boundaries, derives the picture order
count, assigns DPB buffers, marks references (sliding window, MMCO and
frame_num gaps), builds the reference lists of P and B slices and outputs
frames in bumping order. The result is a queue of events, where a DECODE
event carries a `PictureJob` and an OUTPUT event names the DPB buffer of a
frame to display. A DECODE event must be carried out before any later
event.

A picture job is what the hardware is given for one picture. `serialise_job`
writes it into memory as a descriptor, slice list, scaling table and
reference tables in the formats of the Interface Specification, section
"Descriptor". D_CTRL.TRANSFORM_BYPASS is set from
qpprime_y_zero_transform_bypass_flag, and D_BS_ADDR and D_BS_LEN cover the
picture's slice NAL units. `hw_decode_picture` then behaves as the block does
for one picture. It reads the descriptor back with `read_job`, validates it,
decodes the slices with `H264Model` and returns the completion record. A
descriptor that fails validation completes with DESC_ERROR, and one that
needs a feature the build does not decode completes with UNSUPPORTED, both
without decoding.

`H264Model` decodes from the slice data on and never parses headers. The
start of slice data, syntax errors, skipped slice entries and concealment
follow the Interface Specification, sections "Decoding" and "Errors and
concealment". With the default options a P or B slice entry is concealed
and marks the picture UNSUPPORTED, as the current build does. With
`inter_slices` set, which `hv_model` does, P and B slices are decoded as
described under "Inter prediction". After the loop filter the picture is
stored in the model's own copy of the DPB buffer named by TARGET_DPB, and
the motion of a reference frame picture in the model's copy of its motion
store.

## Inter prediction

Parsing and motion derivation are separate. The CAVLC parser of P and B
slices (`decode_inter_slice`, `parse_inter_mb`) fills the syntax fields of
`MbRecord`, and `derive_motion` and `reconstruct_inter` take a parsed record,
so a CABAC parser can fill the same fields and reuse both. `ref_idx` holds
the reference index in use per 8x8 block, including the inferred index of
P_8x8ref0 and P_Skip and the derived indices of direct blocks, and -1 for an
unused list. `mvd` is repeated over the 4x4 blocks of its partition. `mv` and
`ref_pic` (a DPB index, -1 for an unused list) are the derived motion per
luma4x4BlkIdx.

`derive_motion` follows clause 8.4.1 for frame pictures. A neighbouring
partition inside the current macroblock is available only when it precedes
the current partition in decoding order, so a direct 8x8 block counts from
the point where it is derived. Spatial direct uses the 16x16 neighbours of
the macroblock for every direct block. The co-located macroblock is taken
from the model's motion store of RefPicList1[0], at the corner block of each
8x8 block when direct_8x8_inference_flag is 1. Temporal direct maps the
co-located reference to list 0 with the rule of the co-located map of the
reference table (the lowest list 0 index that refers to the same DPB
buffer). A co-located picture with no stored motion (never decoded at this
size, or a field picture) reads as intra.

Prediction uses the interface of `hv_inter_pred.h`, which is the arithmetic
of hv_interp. The reference rectangle is fetched with the margin rule of the
Microarchitecture document, section "Inter prediction", with every row and
column clamped to the picture, and macroblocks, 8x8 blocks or 4x4 blocks that
share their motion are predicted together.

| Function | Arithmetic |
| --- | --- |
| `pred_luma_rect` | quarter-sample luma interpolation, clause 8.4.2.2.1 |
| `pred_chroma_rect` | eighth-sample chroma interpolation of interleaved Cb and Cr, clause 8.4.2.2.2 |
| `weight_samples` | default, explicit and implicit weighted prediction, clause 8.4.2.3 |

Explicit weights come from the slice's weight table. Implicit weights are
passed to `weight_samples` as explicit ones with a log2 denominator of 5 and
zero offsets, and only for bi-predicted blocks. A DPB buffer that holds no
frame of the picture's size reads as 128.

Inter macroblocks dequantise with the Inter Y, Inter Cb and Inter Cr lists.
The loop filter derives bS per 4-sample edge segment. Between two inter
macroblocks bS is 2 when either 4x4 luma block (the 8x8 block with the 8x8
transform) has non-zero coefficients, and 1 when the blocks use different
reference pictures (compared by DPB buffer, whichever list names them) or a
different number of vectors, or when matching vectors differ by 4 or more in
quarter samples. Mixed frame and field edges are not modelled.

The motion store of a reference frame picture is kept per DPB buffer as
`MbMotion`, with the layout of the Interface Specification, section "Buffers
in memory". Vectors are stored per luma4x4BlkIdx, and a concealed
macroblock is stored as intra. `motion_store_bytes` writes the 137 defined
bytes of a macroblock. The reference index of each 8x8 block is kept as well,
because the colZeroFlag of spatial direct needs it and the layout does not
hold it.

## Build and run

The model is built with `dv/model/build.sh` into `build/model/` (or into
`$HV_MODEL_BUILD` when set). The build makes the library `libhv_model.a` and
the programs below.

| Program | Use |
| --- | --- |
| `hv_model [options] in.264 out.yuv` | decodes an Annex B stream to cropped yuv420p in output order |
| `hv_gen_pcm template.264 out.264 [qp] [seed] [field]` | writes a test stream on the parameter sets of a CAVLC template |
| `hv_model_selftest clip.264...` | serialises every picture job and checks the bytes read back |
| `hv_inter_pred_selftest [seed]` | checks the interpolation and weighting against the equations evaluated directly |

`hv_model` decodes every picture through `hw_decode_picture`. A picture that
the hardware rejects with DESC_ERROR or with UNSUPPORTED and no concealed
macroblock is then decoded from the job directly, which is how field
pictures and lossless pictures are decoded. Monochrome pictures are written
with chroma 128.

| Option | Effect |
| --- | --- |
| `-v` | prints the result of every picture, the output order and a summary |
| `-j` | prints every picture job with its slices and reference lists |
| `--direct` | decodes every picture from the job without the descriptor |
| `--mb-dump file` | writes one line per macroblock with its syntax fields, and for P and B macroblocks the inter fields of `format_motion` |

`hv_gen_pcm` mixes I_PCM, Intra16x16 and I_NxN macroblocks in two slices per
picture. The I_PCM samples contain emulation prevention bytes, and each
I_NxN block carries one level at a random scan position. With `field` the
template must have frame_mbs_only_flag 0, and every picture is written as an
IDR top field and a reference bottom field. These streams cover I_PCM and
field pictures, which libx264 does not produce in CAVLC intra streams.

`hv_inter_pred_selftest` interpolates 20000 random blocks of every
partition size and phase, placed up to 40 samples outside a random picture,
and weights random samples with random weights. The expected values are the
equations of the standard evaluated sample by sample on the clamped picture.
It prints `PASS` or `FAIL` with the number of samples checked.

The inter fields of a dump line are `part` (0 16x16, 1 16x8, 2 8x16, 3 8x8
and direct), `sub` (sub_mb_type of the four 8x8 blocks), then per list `refN`
(ref_idx per 8x8 block), `mvdN`, `mvN` (x:y per luma4x4BlkIdx) and `picN`
(DPB index per luma4x4BlkIdx).

`hv_model_selftest` compares every field of each job with the job read back
by `read_job`, including the reference lists, weights and the co-located map,
and checks the expected status and the D_BS range. It prints `N passed, M
failed` and exits non-zero on a failure.

## Clip comparison

`dv/model/run_intra_clips.sh [list] [name-filter]` builds the model and runs
every clip of a list. The default list is
`dv/tests/cases/model_intra_clips.txt`, and `dv/tests/cases/intra_clips.txt`
has the same format. A line holds the clip name and the ffmpeg arguments that
encode it, or `@hv_gen_pcm TEMPLATE QP SEED [field]` for a generated stream.
Each clip is decoded by ffmpeg and by `hv_model`, and the two yuv420p files
must be equal byte for byte. The script ends with `N passed, M failed` and
exits non-zero when a clip fails or when no clip was selected. Clips and logs
are placed in `build/model/clips/`.

`dv/model/run_inter_clips.sh [list] [name-filter]` does the same for P and B
streams. The default list is `dv/tests/cases/inter_clips.txt` (libx264 CAVLC
clips), and `dv/tests/cases/inter_gen_streams.txt` holds streams of the
stream writer `dv/tb/hv_streamgen.cpp`, whose lines start with an option. A
failing clip is reported with the first differing output frame and
macroblock. For a monochrome stream only luma is compared, because ffmpeg
predicts the chroma planes of a 4:0:0 stream with stale weights when explicit
weighting is on.

The stream writer covers inter syntax that libx264 does not produce.

| Option | Effect |
| --- | --- |
| `--inter` | pictures after the IDR are P or B pictures, all of them references (POC type 2) |
| `--refs N` | max_num_ref_frames, 1 to 15, and the range of the active list sizes |
| `--weights explicit` | weighted_pred_flag 1 and weighted_bipred_idc 1 with random weights |
| `--weights implicit` | weighted_bipred_idc 2 |
| `--direct spatial`, `temporal` | direct_spatial_mv_pred_flag of every B slice (random by default) |
| `--no-inference` | direct_8x8_inference_flag 0 |
| `--long-term` | picture 1 becomes long-term frame index 0 through MMCO 4 and 6 |
| `--far` | one vector difference in five is up to 400 samples |
| `--skip-pct P` | share of skipped macroblocks |

## Library interface

A testbench links `libhv_model.a` and includes `hv_driver.h`, `hv_model.h`
and `hv_descriptor.h`. The lower-level headers `hv_bitreader.h`,
`hv_tables.h` and `hv_syntax.h` are public as well.

| Name | Description |
| --- | --- |
| `split_annexb(data, size, base)` | NAL units of a byte stream placed at address `base` |
| `H264Driver::push_nal(mem, nal)` | feeds one NAL unit and queues events |
| `H264Driver::flush()` | ends the stream and outputs every stored frame |
| `H264Driver::events`, `log` | event queue and driver warnings |
| `serialise_job(job, mem, desc_addr, area_addr)` | writes the descriptor and tables, sets the addresses in the job and returns the next free address |
| `descriptor_bytes`, `slice_entry_bytes`, `scaling_table_bytes`, `ref_table_bytes` | byte images of the formats |
| `read_job(mem, desc_addr, stream_cfg, job, err)` | reads and validates a descriptor, returns STATUS_OK, STATUS_DESC_ERROR or STATUS_UNSUPPORTED |
| `hw_decode_picture(model, mem, desc_addr, stream_cfg, out, out_cfg, job_out)` | one picture as the hardware decodes it, optionally writing NV12 and tiled output into `out` |
| `H264Model::decode_picture(job, mem)` | decodes a job directly and returns macroblock and concealment counts |
| `H264Model::on_mb` | called for every macroblock in decoding order, before the loop filter |
| `H264Model::records()` | macroblock records of the last picture, indexed by address |
| `H264Model::unfiltered()`, `filtered()` | last picture before and after the loop filter (a field alone) |
| `H264Model::dpb(i)` | DPB frame i (0 to 16) |
| `H264Model::options` | diagnostic settings, see below |
| `write_tiled`, `write_nv12` | DPB buffer and NV12 output images |
| `format_mb(record)` | one line of a record's syntax fields |
| `format_motion(record)` | the inter fields of a dump line |
| `H264Model::motion(i)` | motion store of DPB buffer i, empty when it holds no reference frame picture |
| `motion_store_bytes(motion, out)` | the defined bytes of one macroblock's motion store entry |
| `pred_luma_rect`, `pred_chroma_rect`, `weight_samples` | inter prediction arithmetic, `hv_inter_pred.h` |

`MbRecord` follows `mb_info_t` and the data blocks of the Microarchitecture
document, section "Macroblock records". `coef` holds the levels per block in
raster order with the block indices of `mb_syn_t`, and I_PCM samples in blocks
0 to 15 and 19 to 26. `res` holds the residual saturated to [-256, 255] and
`pix` the reconstruction before the loop filter. `intra_modes` repeats an
Intra8x8PredMode over its four blocks and holds 2 for other kinds. `qp_y` of
an I_PCM macroblock is the running QPY, and its TotalCoeff counts are 16. The
`coef_sent` mask names the coded blocks and `res_sent` the blocks with a
non-zero residual input, so records should be compared by value rather than
by mask.

The defaults of `ModelOptions` are the hardware's rules, and the other
values serve as diagnostics.

| Option | Default | Effect of another value |
| --- | --- | --- |
| `max_ue_leading_zeros` | 15 | allows another Exp-Golomb prefix length in slice data |
| `conceal_any_slice` | true | false conceals from neighbours of the same slice only |
| `epb_state_from_memory` | true | false starts every slice with no zero bytes counted toward an emulation prevention byte |
| `inter_slices` | false | true decodes P and B slices of frame pictures instead of concealing them |

## Files

| File | Contents |
| --- | --- |
| `hv_bitreader.h` | memory readers and the RBSP bit reader with positions as stored |
| `hv_tables.h`, `hv_tables.cpp` | scans, default scaling lists, CBP mapping, chroma QP, loop filter and CAVLC tables |
| `hv_syntax.h`, `hv_syntax.cpp` | Annex B split, SPS with VUI, PPS and slice header |
| `hv_job.h` | picture job and slice with reference table |
| `hv_driver.h`, `hv_driver.cpp` | `H264Driver` |
| `hv_model.h`, `hv_model.cpp` | `H264Model` with parsing, reconstruction, concealment and loop filter |
| `hv_model_inter.cpp` | P and B slice parsing, motion derivation, inter reconstruction, boundary strengths and motion store |
| `hv_inter_pred.h`, `hv_inter_pred.cpp` | interpolation and weighted prediction |
| `hv_descriptor.h`, `hv_descriptor.cpp` | memory formats, `read_job`, `hw_decode_picture` and output writers |
| `hv_model_main.cpp` | `hv_model` |
| `hv_gen_pcm.cpp` | `hv_gen_pcm` |
| `hv_model_selftest.cpp` | `hv_model_selftest` |
| `hv_inter_pred_selftest.cpp` | `hv_inter_pred_selftest` |
| `build.sh`, `run_intra_clips.sh`, `run_inter_clips.sh` | build and clip comparisons |

## Coverage

The model decodes CAVLC I slices of 8-bit 4:2:0 and monochrome frame and
field pictures exactly. This covers every I macroblock type including
I_PCM, transform_size_8x8_flag, every intra prediction mode with its
availability rules, constrained_intra_pred_flag, scaling matrices, both
chroma QP offsets, transform bypass and the loop filter with every
disable_deblocking_filter_idc and offset. The driver handles POC types 0 to
2, frame and field reference marking and the reference lists of P and B
slices.

With `inter_slices` the model decodes CAVLC P and B slices of frame pictures
exactly. This covers skip runs, every P and B macroblock and sub-macroblock
type, intra macroblocks in P and B slices, up to 16 references, long-term
references, spatial and temporal direct with either direct_8x8_inference_flag,
explicit and implicit weighted prediction and vectors far outside the
picture. Every clip of both inter lists matches ffmpeg byte for byte (in
luma only for the monochrome stream).

P and B field pictures, CABAC, MBAFF, 4:2:2 and 4:4:4, bit depths above 8 and
the parse stage's cycle limit per macroblock are not modelled.
