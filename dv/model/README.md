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
concealment". A CAVLC P or B slice entry is concealed and marks the picture
UNSUPPORTED. After the loop filter the picture is stored in the model's own
copy of the DPB buffer named by TARGET_DPB.

## CABAC

CABAC slices of I, P and B type are decoded by `CabacSliceDecoder` in
`hv_model_cabac.cpp` on top of the arithmetic decoder of `hv_cabac.h`. The
slice data starts with the cabac_alignment_one_bit run, the 460 contexts
are initialised from SliceQPY and cabac_init_idc, and each macroblock is
followed by end_of_slice_flag. The syntax of P and B macroblocks (mb_skip_flag,
partitions, sub_mb_type, ref_idx and mvd) is stored in the `MbRecord`
inter fields, with `ref_idx` -1 for an unused list or a direct block and
`partition` 3 for B_Skip and B_Direct_16x16. Motion derivation and inter
prediction are not modelled yet. An inter macroblock takes the samples of
the co-located macroblock of the concealment reference (128 without one),
and its picture is marked UNSUPPORTED, so only the parsing of P and B
slices is checked today. `hw_decode_picture` still completes a CABAC
descriptor with UNSUPPORTED, as the hardware build does, so `hv_model`
decodes CABAC pictures from the job directly.

The ctxIdxInc of clause 9.3.3.1.1 reads the following state of the left
and upper neighbours (A and B). Only the sum of the two absolute mvd
values is compared, against 3 and 32, so each can be held saturated at 33.

| Syntax element | State of neighbour A and B |
| --- | --- |
| mb_skip_flag | skipped |
| mb_type in I slices | I_NxN |
| mb_type in B slices | B_Skip or B_Direct_16x16 |
| transform_size_8x8_flag | transform_size_8x8_flag |
| intra_chroma_pred_mode | intra other than I_PCM, with a mode other than DC |
| coded_block_pattern | CBP bit of the adjacent 8x8 block, chroma CBP |
| ref_idx | ref_idx above 0 in the adjacent 8x8 block, which is not direct |
| mvd | absolute mvd of the adjacent 4x4 block for the same list and component |
| coded_block_flag | the adjacent block's flag (through the CBP bit for 8x8 blocks), I_PCM, skip, and whether the current macroblock is intra when the neighbour is missing |

mb_qp_delta depends on the mb_qp_delta of the previous macroblock of the
slice instead.

The CAVLC error rules apply to CABAC as well. A syntax element outside its
range, a read past the end of the NAL unit, a cabac_alignment_one_bit of 0
and a pcm_alignment_zero_bit of 1 are syntax errors. The slice must end
exactly where its NAL unit does:

* after end_of_slice_flag equal to 1, the last bit that the arithmetic
  decoder read must be 1 (the rbsp_stop_one_bit), and only zero bytes and
  cabac_zero_words may follow the byte that holds it;
* end_of_slice_flag equal to 0 in the last macroblock of the picture is an
  error.

The bits between the stop bit and the end of its byte are not checked,
because libx264 sets the last bit of that byte in about half of its
pictures.
libx264 does the same to the byte before the samples of an I_PCM
macroblock, and there the bit is a syntax error as the Interface
Specification requires. libx264 writes I_PCM macroblocks only in lossless
streams, and cabac_i64_lossless_pcm, where two of the four pictures carry
the bit, fails its comparison with ffmpeg for this reason.

The decoder counts its bins (`CabacDecoder::bins()`). Conforming
macroblocks of libx264 need up to 10107 bins at QP 1 (cabac_i64_q1_noise)
and 8388 in a B slice at QP 2 (cabac_pb_q2). At one bin per cycle this is
more than the parse stage's limit of 4096 cycles per macroblock, which the
model does not apply.

## Build and run

The model is built with `dv/model/build.sh` into `build/model/` (or into
`$HV_MODEL_BUILD` when set). The build makes the library `libhv_model.a` and
the programs below.

| Program | Use |
| --- | --- |
| `hv_model [options] in.264 out.yuv` | decodes an Annex B stream to cropped yuv420p in output order |
| `hv_gen_pcm template.264 out.264 [qp] [seed] [field]` | writes a test stream on the parameter sets of a CAVLC template |
| `hv_model_selftest clip.264...` | serialises every picture job and checks the bytes read back |
| `hv_cabac_selftest` | checks the CABAC engine and its context initialisation |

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
| `--mb-dump file` | writes one line per macroblock with its syntax fields |

`hv_gen_pcm` mixes I_PCM, Intra16x16 and I_NxN macroblocks in two slices per
picture. The I_PCM samples contain emulation prevention bytes, and each
I_NxN block carries one level at a random scan position. With `field` the
template must have frame_mbs_only_flag 0, and every picture is written as an
IDR top field and a reference bottom field. These streams cover I_PCM and
field pictures, which libx264 does not produce in CAVLC intra streams.

`hv_cabac_selftest` codes 200 random runs of decision, bypass and
terminate bins with an I_PCM break through `CabacEncoder` and
`CabacDecoder`, and requires equal bins, equal context states and a decoder
that stops exactly after the stop bit. It also checks m, n, pStateIdx and
valMPS at 15 points of the tables against values worked out by hand.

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

`dv/model/run_cabac_clips.sh [name-filter]` runs the CABAC self-test and
the three CABAC lists below, with clips and logs in
`build/model/cabac_clips/`. It ends with `N passed, M failed` and exits
non-zero on a failure.

| List | Source | Check |
| --- | --- | --- |
| `dv/tests/cases/cabac_clips.txt` | libx264 I slices | bit-exact to ffmpeg, no error reported by either |
| `dv/tests/cases/cabac_pb_clips.txt` | libx264 P and B slices | every slice parses to its end, no macroblock concealed, macroblock types and partitions equal to those of `ffmpeg -debug mb_type` |
| `dv/tests/cases/cabac_gen_streams.txt` | `hv_streamgen --cabac` | bit-exact to ffmpeg, or for a damaged stream at least one picture with errors |

The first and third lists have the formats of `intra_clips.txt` and
`gen_streams.txt`, so `dv/tests/make_clips.sh` and `dv/tests/make_gen.sh`
write them into `build/clips/` as well.

The CABAC streams come from `build/tb/hv_streamgen` (`dv/tb/hv_streamgen.cpp`),
the testbench's random writer of intra streams. `--cabac` sets
entropy_coding_mode_flag and codes the slice data with `CabacEncoder`,
including I8x8 macroblocks when `--t8x8` is given and I_PCM samples after
the encoder flush. `--zero-words N` appends N cabac_zero_words, each stored
as 0x000003, to every slice NAL unit. `--field` writes every frame as a top
field (IDR in the first frame) and a reference bottom field, and works with
either entropy coder. `--p-slices` and `--b-slices` code every picture
after the first IDR picture or field as P or B slices (alternating when
both are given) of intra macroblocks with a random cabac_init_idc. These
check the context tables of P and B slices, including those of field
pictures, without inter prediction. Together with the libx264 clips they
use every context that I, P and B slices can reach under each table,
except ctxIdx 70 to 72 (MBAFF) and ctxIdx 236 of cabac_init_idc 1 (a
fifth level above 1 in an Intra16x16 DC block). The damage
options act on CABAC slices as they do on CAVLC slices.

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
| `H264Model::on_cabac_bin` | called for every CABAC bin with the macroblock address, ctxIdx (-1 for bypass, 276 for terminate) and value |
| `H264Model::records()` | macroblock records of the last picture, indexed by address |
| `H264Model::unfiltered()`, `filtered()` | last picture before and after the loop filter (a field alone) |
| `H264Model::dpb(i)` | DPB frame i (0 to 16) |
| `H264Model::options` | diagnostic settings, see below |
| `write_tiled`, `write_nv12` | DPB buffer and NV12 output images |
| `format_mb(record)` | one line of a record's syntax fields |

`hv_cabac.h` is the reference for the arithmetic coding engine of clause
9.3 and can be used on its own.

| Name | Description |
| --- | --- |
| `CABAC_NUM_CTX` | 460 contexts, ctxIdx 0 to 459 |
| `CabacCtx` | `state` (pStateIdx) and `mps` (valMPS) |
| `cabac_init_contexts(ctx, slice_type, cabac_init_idc, slice_qp)` | clause 9.3.1.1 for an `HwSliceType` |
| `cabac_init_mn(ctx_idx, slice_type, cabac_init_idc, m, n)` | m and n of tables 9-12 to 9-33 |
| `CabacDecoder(br)` | decoder over a `BitReader` with `start()`, `decision(ctx)`, `bypass()`, `terminate()`, `range()` and `offset()` |
| `CabacEncoder` | encoder with `start()`, `decision(ctx, bin)`, `bypass(bin)`, `terminate(bin)`, `finish()`, `put_bits(value, count)` and `bytes()` |
| `kCabacRangeLps`, `kCabacNextLps` | rangeTabLPS and transIdxLPS |
| `kCabacSig8x8`, `kCabacLast8x8` | ctxIdxInc of 8x8 blocks, table 9-43 |

`CabacDecoder::start()` reads 9 bits. `terminate()` reads no bit when it
returns 1, so the reader then stands right after the last bit of the
encoder flush, which is where pcm_alignment_zero_bit or the trailing bits
begin. `CabacEncoder::terminate(1)` performs the flush, and its last bit is
the rbsp_stop_one_bit after end_of_slice_flag. `bytes()` holds RBSP bytes
without emulation prevention.

`MbRecord` follows `mb_info_t` and the data blocks of the Microarchitecture
document, section "Macroblock records". `coef` holds the levels per block in
raster order with the block indices of `mb_syn_t`, and I_PCM samples in blocks
0 to 15 and 19 to 26. `res` holds the residual saturated to [-256, 255] and
`pix` the reconstruction before the loop filter. `intra_modes` repeats an
Intra8x8PredMode over its four blocks and holds 2 for other kinds. `qp_y` of
an I_PCM macroblock is the running QPY, and its TotalCoeff counts are 16.
In a CABAC macroblock with the 8x8 transform the four counts of an 8x8
block hold its number of non-zero levels. The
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

## Files

| File | Contents |
| --- | --- |
| `hv_bitreader.h` | memory readers and the RBSP bit reader with positions as stored |
| `hv_tables.h`, `hv_tables.cpp` | scans, default scaling lists, CBP mapping, chroma QP, loop filter and CAVLC tables |
| `hv_syntax.h`, `hv_syntax.cpp` | Annex B split, SPS with VUI, PPS and slice header |
| `hv_job.h` | picture job and slice with reference table |
| `hv_driver.h`, `hv_driver.cpp` | `H264Driver` |
| `hv_model.h`, `hv_model.cpp` | `H264Model` with parsing, reconstruction, concealment and loop filter |
| `hv_cabac.h`, `hv_cabac.cpp` | CABAC engine, context tables and `hv_cabac_selftest` |
| `hv_model_cabac.cpp` | CABAC slice data |
| `hv_descriptor.h`, `hv_descriptor.cpp` | memory formats, `read_job`, `hw_decode_picture` and output writers |
| `hv_model_main.cpp` | `hv_model` |
| `hv_gen_pcm.cpp` | `hv_gen_pcm` |
| `hv_model_selftest.cpp` | `hv_model_selftest` |
| `build.sh`, `run_intra_clips.sh`, `run_cabac_clips.sh` | build and clip comparisons |
| `compare_mb_types.awk` | macroblock types of `hv_model` against `ffmpeg -debug mb_type` |

## Coverage

The model decodes CAVLC and CABAC I slices of 8-bit 4:2:0 and monochrome
frame and field pictures exactly, and parses CABAC P and B slices. This covers every I macroblock type including
I_PCM, transform_size_8x8_flag, every intra prediction mode with its
availability rules, constrained_intra_pred_flag, scaling matrices, both
chroma QP offsets, transform bypass and the loop filter with every
disable_deblocking_filter_idc and offset. The driver handles POC types 0 to
2, frame and field reference marking and the reference lists of P and B
slices.

Inter reconstruction, CAVLC P and B macroblocks, MBAFF, 4:2:2 and 4:4:4,
bit depths above 8 and the parse stage's cycle limit per macroblock are
not modelled.
