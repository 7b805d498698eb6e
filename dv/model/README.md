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
without decoding. `read_error_before_start` gives the completion of a
picture of any standard whose descriptor, slice-list or table read before
its start gets an AXI error. The picture never starts, so it reports no
macroblock and nothing concealed, with AXI_ERROR, or with the DESC_ERROR or
UNSUPPORTED of a descriptor that was read, which rank above it.

`H264Model` decodes from the slice data on and never parses headers. The
start of slice data, syntax errors, skipped slice entries and concealment
follow the Interface Specification, sections "Decoding" and "Errors and
concealment". The zero bytes before the data address that count toward an
emulation-prevention byte are read from memory, and no byte exists below
address 0, so slice data at address 0 follows no zero byte and data at
address 1 at most one. With the default options a P or B slice entry is concealed
and marks the picture UNSUPPORTED, as the current build does. With
`inter_slices` set, which `hv_model` does, CAVLC and CABAC P and B slices
are decoded as described under "Inter prediction", and MBAFF frames and
field pictures as described under "Interlaced pictures". After the loop
filter the picture is stored in the model's own copy of the DPB buffer
named by TARGET_DPB, and the motion of a reference picture in the model's
copy of its motion store.

## Inter prediction

Parsing and motion derivation are separate. The CAVLC parser of P and B
slices (`decode_inter_slice`, `parse_inter_mb`) and the CABAC parser
(`CabacSliceDecoder`) fill the syntax fields of `MbRecord`, and
`derive_motion` and `reconstruct_inter` take a parsed record from either.
`ref_idx` holds
the reference index in use per 8x8 block, including the inferred index of
P_8x8ref0 and P_Skip and the derived indices of direct blocks, and -1 for an
unused list. `mvd` is repeated over the 4x4 blocks of its partition. `mv` and
`ref_pic` (a DPB index, -1 for an unused list) are the derived motion per
luma4x4BlkIdx. A ref_idx whose reference-table entry is not valid is a
syntax error, whether it is coded or inferred because the list holds one
entry.

`derive_motion` follows clause 8.4.1 for frame pictures. A neighbouring
partition inside the current macroblock is available only when it precedes
the current partition in decoding order, so a direct 8x8 block counts from
the point where it is derived. Spatial direct uses the 16x16 neighbours of
the macroblock for every direct block. The co-located macroblock is taken
from the model's motion store of RefPicList1[0], at the corner block of each
8x8 block when direct_8x8_inference_flag is 1. Temporal direct maps the
co-located reference to list 0 with the rule of the co-located map of the
reference table (the lowest list 0 index that refers to the same DPB
buffer), and uses index 0 when no list 0 entry refers to that buffer. A
co-located picture with no stored motion (never decoded at this size, or a
field picture) reads as intra.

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
quarter samples (2 in the field macroblocks of field pictures and MBAFF
frames, whose vertical vectors are in field samples).

The motion store of a reference picture is kept per DPB buffer as
`MbMotion`, with the layout of the Interface Specification, section "Buffers
in memory", indexed by macroblock position in the frame. Vectors are stored per luma4x4BlkIdx, and a concealed
macroblock is stored as intra. `motion_store_bytes` writes the 148 defined
bytes of a macroblock, including the reference indices of each 8x8 block
that the colZeroFlag of spatial direct needs. `field_pic` gives byte 136 [2],
which is set for every macroblock of a field picture.

## Interlaced pictures

MBAFF frames and field pictures use the frame and field parts of the
decoder above with the rules of ITU-T H.264 for interlaced video. Both are
decoded through their descriptors when `ModelOptions::hw_interlaced` is
set, which `hv_model` does.

In an MBAFF frame the macroblock address runs over pairs, and a record's
`mb_x` and `mb_y` give the pair column and twice the pair row, plus 1 for
the bottom macroblock. `field` holds mb_field_decoding_flag. `luma_row` and
`chroma_row` map a macroblock row to its picture row, which interleaves
for a field macroblock. Every neighbour is found through clause 6.4.12.2
(`mbaff_locate`), so nC, the ctxIdxInc of every CABAC element, intra
prediction modes and samples and vector prediction follow the frame or
field structure of each pair. Intra samples are read one at a time through
`luma_at` and `chroma_at`.

| Rule | Where it applies |
| --- | --- |
| mb_field_decoding_flag of a pair that codes none is inferred from the left pair, then the upper pair, of the same slice | skipped pairs, and the skip flags read before the flag |
| a skipped top macroblock takes the flag that the bottom macroblock codes | CAVLC reads the flag ahead, CABAC the bottom skip flag and the flag |
| end_of_slice_flag follows the bottom macroblock of each pair only | CABAC |
| a field neighbour's vertical vector is doubled and its reference index halved for a frame macroblock, and the reverse for a field macroblock (the division truncates) | vector prediction, P_Skip, spatial direct |
| a field neighbour's ref_idx counts as zero up to 1 for a frame macroblock, and a vertical mvd is scaled like a vector | CABAC ctxIdxInc |
| block 2 of an I8x8 frame macroblock beside a field pair takes Intra4x4PredMode 3 of an I4x4 left neighbour's 8x8 block | Intra8x8PredMode |
| field macroblocks use the field scans and the field contexts of the significance map | both entropy coders |

A field macroblock of an MBAFF frame predicts from fields. Reference index
i names list entry i/2, with the parity of the macroblock for even i and
the other parity for odd i. The prediction reads a field view of the DPB
frame (`reference_field`). The chroma vector is offset by 2 in eighth
samples between fields of opposite parity (clause 8.4.1.4), explicit
weights are taken for entry i/2, and implicit weights and temporal direct
use field order counts. A field picture predicts from the fields that its
lists name, with the same chroma offset.

The co-located macroblock of the direct modes is found in the motion store
of RefPicList1[0] by position. A frame macroblock over a field pair takes
the field closer in order count (the bottom one on a tie) with Fld_To_Frm
scaling, and a field macroblock over a frame pair takes the upper or lower
frame macroblock by 8x8 row with Frm_To_Fld scaling. A field picture takes
the field of RefPicList1[0] itself when that frame was decoded as field
pictures, and otherwise the field macroblock of its own parity or the
frame macroblocks as above. Temporal direct maps the co-located reference
to the lowest list 0 index of the same field, of the same-parity field of
a frame, or of the frame that holds a field.

The loop filter of MBAFF frames (`deblock_mbaff`) filters every edge line
by line, and the p macroblock of a line is the one that holds its p0
sample. This covers left edges between frame and field pairs, whose bS and
QP change from line to line. A frame macroblock at the top of its pair
under a field pair filters its top edge twice, once per field. bS 4 is
used on vertical macroblock edges, and on horizontal ones only between two
frame macroblocks. On a mixed left edge the chroma line k of a frame
macroblock takes the bS of luma line 4(k/2) + k%2, which has the same p
macroblock, as ffmpeg does.

`hw_decode_picture` reads the field order counts of MBAFF frames from
D_FIELD_POC and from bytes 1 to 3 of each frame reference entry. A field
picture writes only the row slots of its parity into the tiled DPB buffer
and only the rows of its parity into NV12 output. The motion of a field
picture is stored in frame row 2y + bottom_field_flag, so both fields of a
frame fill one store, as the two macroblocks of an MBAFF field pair do.

## CABAC

CABAC slices of I, P and B type are decoded by `CabacSliceDecoder` in
`hv_model_cabac.cpp` on top of the arithmetic decoder of `hv_cabac.h`. The
slice data starts with the cabac_alignment_one_bit run, the 460 contexts
are initialised from SliceQPY and cabac_init_idc, and each macroblock is
followed by end_of_slice_flag. The syntax of P and B macroblocks (mb_skip_flag,
partitions, sub_mb_type, ref_idx and mvd) is stored in the `MbRecord`
inter fields, with `partition` 3 for B_Skip and B_Direct_16x16. The parser
leaves `ref_idx` at -1 for a direct block, and `derive_motion` then fills in
the derived index, which the ctxIdxInc of ref_idx does not read. Each inter
macroblock is derived and predicted before the next one is parsed, as in
CAVLC slices. Without `inter_slices` an inter macroblock takes the samples
of the co-located macroblock of the concealment reference (128 without one)
and its picture is marked UNSUPPORTED.

`hw_decode_picture` completes a CABAC descriptor with UNSUPPORTED, as the
hardware build does, unless `ModelOptions::hw_cabac` is set. A testbench
sets it on its `H264Model` (`model.options.hw_cabac = true`) once the RTL
decodes CABAC. `hv_model` sets it, so CABAC frame pictures are decoded
through their descriptors.

The ctxIdxInc of clause 9.3.3.1.1 reads the following state of the left
and upper neighbours (A and B). Only the sum of the two absolute mvd
values is compared, against 3 and 32. In MBAFF frames the vertical value of
a frame neighbour is halved for a field macroblock, so a value saturated for
the sum must be held up to 66.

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
range, a read past the end of the NAL unit and a cabac_alignment_one_bit of
0 are syntax errors. The slice must end exactly where its NAL unit does:

* after end_of_slice_flag equal to 1, the last bit that the arithmetic
  decoder read must be 1 (the rbsp_stop_one_bit), and only zero bytes and
  cabac_zero_words may follow the byte that holds it;
* end_of_slice_flag equal to 0 in the last macroblock of the picture is an
  error.

The bits between the stop bit and the end of its byte are not checked, nor
are the bits between the terminate bin of an I_PCM mb_type and its samples.
libx264 sets the last bit of that byte in about half of its pictures, and
does the same before the samples of an I_PCM macroblock in lossless streams
(cabac_i64_lossless_pcm).

The decoder counts its bins (`CabacDecoder::bins()`). Because the parse
stage decodes at most one bin per cycle, a macroblock of more than 16384
bins must exceed the parse cycle limit of CABAC slices, and the model
reports it as a syntax error. Below that count the model cannot tell
whether the hardware keeps to the limit. Conforming macroblocks of libx264
need up to 10107 bins at QP 1 (cabac_i64_q1_noise) and 8388 in a B slice
at QP 2 (cabac_pb_q2).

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
| `--mb-dump file` | writes one line per macroblock with its syntax fields, `field` for a field macroblock of an MBAFF frame, and for P and B macroblocks the inter fields of `format_motion` |
| `--mb-data file` | writes a `picture` line per picture (sequence number, width in macroblocks, macroblock count, structure, constrained_intra_pred, chroma format, CABAC) and one `mb` line per macroblock in decoding order with its address, position, slice, kind, field flag, modes, CBP, coefficient counts, residual blocks and samples before the loop filter, which the unit testbenches of hv_nbr and hv_ipred read (`dv/model/mbaff_unit_data.sh`) |
| `--hw-view` | writes every picture decoded through its descriptor as NV12 output and into a tiled DPB buffer, both filled with 0xa5 before, and counts a picture as an error when a written row differs from the model's DPB frame or a row that the picture must not write was written |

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

`dv/model/run_inter_clips.sh [list] [name-filter]` does the same for P and B
streams. It takes four lists:

| List | Streams |
| --- | --- |
| `dv/tests/cases/inter_clips.txt` (default) | libx264 CAVLC clips |
| `dv/tests/cases/inter_gen_streams.txt` | CAVLC streams of the stream writer |
| `dv/tests/cases/cabac_inter_clips.txt` | the same libx264 clips coded with CABAC, and the usage clip of the requirements |
| `dv/tests/cases/cabac_inter_gen_streams.txt` | the writer streams coded with CABAC |

Lines of the stream writer `dv/tb/hv_streamgen.cpp` start with an option. A
failing clip is reported with the first differing output frame and
macroblock. For a monochrome stream only luma is compared, because ffmpeg
predicts the chroma planes of a 4:0:0 stream with stale weights when explicit
weighting is on.

The stream writer covers inter syntax that libx264 does not produce. With
`--cabac` the P and B pictures are coded with CABAC, including skipped
macroblocks, every inter mb_type and sub_mb_type of the CABAC tables and
mvd values beyond the prefix of nine bins.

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
| `--invalid-ref` | list 0 holds one entry more than there are decoded references |
| `--mvd-overflow` | one vector difference in twenty is outside [-32768, 32767] (CABAC only) |
| `--huge-levels` | every coefficient level of a coded block is 32767 or -32768 |
| `--mixed-slices` | every second slice of a B picture is a P slice, and slice_type is coded as 0 to 4 |

In pictures of mixed P and B slices ffmpeg filters an edge between a
bi-predicted B_Skip macroblock and the P_Skip macroblock below it in the
next slice, both with zero vectors to the same picture, as if the strength
were 0, where the standard (clause 8.7.2.1, a different number of motion
vectors) and the model give 1. The CAVLC stream of this
kind in `inter_gen_streams.txt` is therefore written with
disable_deblocking_filter_idc 2.

`dv/model/run_cabac_clips.sh [name-filter]` runs the CABAC self-test and
the three CABAC lists below, with clips and logs in
`build/model/cabac_clips/`. It ends with `N passed, M failed` and exits
non-zero on a failure.

| List | Source | Check |
| --- | --- | --- |
| `dv/tests/cases/cabac_clips.txt` | libx264 I slices | bit-exact to ffmpeg, no error reported by either |
| `dv/tests/cases/cabac_pb_clips.txt` | libx264 P and B slices | bit-exact to ffmpeg, no error reported by either, macroblock types and partitions equal to those of `ffmpeg -debug mb_type` |
| `dv/tests/cases/cabac_gen_streams.txt` | `hv_streamgen --cabac` | bit-exact to ffmpeg, or for a damaged stream at least one picture with errors, which for the last three options above must include the error they provoke |

The first and third lists have the formats of `intra_clips.txt` and
`gen_streams.txt`, so `dv/tests/make_clips.sh` and `dv/tests/make_gen.sh`
write them into `build/clips/` as well.

The CABAC streams come from `build/tb/hv_streamgen` (`dv/tb/hv_streamgen.cpp`),
the testbench's random stream writer. `--cabac` sets
entropy_coding_mode_flag and codes the slice data with `CabacEncoder`,
including I8x8 macroblocks when `--t8x8` is given and I_PCM samples after
the encoder flush. `--zero-words N` appends N cabac_zero_words, each stored
as 0x000003, to every slice NAL unit. `--field` writes every frame as a top
field (IDR in the first frame) and a reference bottom field, and works with
either entropy coder. `--p-slices` and `--b-slices` code every picture
after the first IDR picture or field as P or B slices (alternating when
both are given) of intra macroblocks with a random cabac_init_idc. These
check the context tables of P and B slices, including those of field
pictures, and do not combine with `--inter`. Together with the libx264 clips they
use every context that I, P and B slices can reach under each table,
except ctxIdx 70 to 72, which the MBAFF clips of `mbaff_clips.txt` use,
and ctxIdx 236 of cabac_init_idc 1 (a fifth level above 1 in an
Intra16x16 DC block). The damage
options act on CABAC slices as they do on CAVLC slices.

`dv/model/run_field_clips.sh [list] [name-filter]` compares interlaced
streams in the same way, with clips and logs in `build/model/field_clips/`.
Every stream is decoded with `hv_model --hw-view`, and a clip passes only
when the output equals ffmpeg's byte for byte, neither decoder reports an
error or a warning and the hardware view of every picture is right.

| List | Streams |
| --- | --- |
| `dv/tests/cases/mbaff_clips.txt` (default) | libx264 MBAFF clips (`-flags +ildct+ilme`) in CAVLC and CABAC, top and bottom field first, 48, 176 and 1920 wide, some with explicit weights added by `hv_fieldgen` |
| `dv/tests/cases/field_clips.txt` | field pictures of `hv_fieldgen`, alone and among frame and MBAFF frame pictures, and CABAC field pictures |
| `dv/tests/cases/cabac_mbaff_gen_streams.txt` | CABAC MBAFF I and P frames of `hv_fieldgen --cabac-mbaff` |

libx264 chooses field pairs only where the picture shows combing, so the
MBAFF clips interlace a scrolling source (`interlace` filter at 50 frames
per second), which gives a mix of frame and field pairs. libx264 writes no
explicit weights in MBAFF streams ("interlace + weightp is not
implemented") and no field pictures, so `hv_fieldgen` writes both. A line
with `--add-weights` names a clip that an earlier line of the list
encodes.

`hv_fieldgen` (`dv/tb/hv_fieldgen.cpp`) writes CAVLC field pictures with
random P and B macroblock syntax, and on request frame or MBAFF frame
pictures among them. `run_field_clips.sh` builds it into `build/model/`
from the bit writer and code tables of `hv_streamgen`. Frames are coded in the order I0 P2 B1 P4 B3 and
so on, every field a reference with the order count 4 times the display
index plus 2 for the second field, and the second field of the first
frame is a P field that refers to the first. Residual levels are few and
small, because a conforming stream keeps every transform value within 16
bits and ffmpeg wraps where the model saturates.

| Option | Effect |
| --- | --- |
| `--size WxH` | picture size, whole macroblock pairs |
| `--frames N`, `--refs N` | frames and max_num_ref_frames |
| `--weights none\|explicit\|implicit` | weighted_pred_flag and weighted_bipred_idc |
| `--direct spatial\|temporal\|random` | direct_spatial_mv_pred_flag of every B field |
| `--bottom-first` | the bottom field of every frame is coded first |
| `--reorder` | list 1 of every B field starts with the other-parity field of the previous frame, so co-located fields of both parities occur |
| `--frame-pct P` | share of frames after the first that are coded as one frame picture, with the bottom field 2 after the top field in order count |
| `--frames-only` | every frame, the first one included, is coded as one frame picture, so the stream is interlaced but holds no field picture |
| `--mbaff` | mb_adaptive_frame_field_flag 1, so the frame pictures are MBAFF frames with a random field flag per pair (inferred for pairs of two skipped macroblocks) |
| `--skip-pct P`, `--intra-pct P`, `--far-pct P` | shares of skipped, intra and far vector differences |
| `--mvd-max N` | bound of the other vector differences (12 by default), 0 to repeat the predicted vectors |
| `--deblock 0\|1\|2` | disable_deblocking_filter_idc of every slice (random by default) |
| `--b-fields-over-frames` | every P frame after the first is one frame picture (an MBAFF frame with `--mbaff`) and every B frame a field pair whose list 0 holds every reference field, so each B field takes its co-located motion from a frame |
| `--field-pct P`, `--intra-pair-pct P` | shares of field pairs (50) and of pairs of two intra macroblocks (0) in MBAFF frames |
| `--direct-pct P` | share of coded B macroblocks that are B_Direct_16x16 or B_8x8 with direct blocks (half of them on average), instead of a uniform draw over every mb_type |
| `--cabac` | instead, CABAC field pictures of P and B slices from the generator of `hv_streamgen` with `--inter --field --cabac`, which its own command line does not allow (POC type 2, so both fields of a frame share an order count), taking only the options above `--bottom-first` and `--skip-pct` |
| `--all-kinds` | instead, P and B field pictures of the same generator, CAVLC unless `--cabac` is given, with transform_size_8x8_flag allowed, so every partition shape, every intra macroblock kind and prediction mode (I8x8 in CABAC only) and I_PCM occur in field pictures |
| `--add-weights IN` | instead of writing field pictures, copies stream IN with weighted_pred_flag 1, weighted_bipred_idc 1 and a random pred_weight_table in every P and B slice, the slice data unchanged (realigned after the header in CABAC slices) |
| `--cabac-mbaff` | instead, CABAC MBAFF I frames (`dv/tb/hv_cabac_mbaff.h`), one slice each unless `--slice-starts` or `--slice-pct` is given, the first an IDR picture, with `--size`, `--frames` and `--seed` and the options below |
| `--layout T,T,...` | one token per pair in raster order, repeated over the picture: `F` frame, `f` field or `r` random pair, then the top and bottom macroblock as `n` I_NxN, `d` Intra16x16 without AC blocks, `a` Intra16x16 with AC blocks, `p` I_PCM or `r` random, and in P frames `m` a P macroblock or `s` P_Skip (random pairs and kinds without it) |
| `--p-layout T,T,...` | with `--p-frames`, the layout of the P frames, while `--layout` then applies to the I frame alone |
| `--slice-starts P,...` | a new slice at each named pair address (1 or more) of every MBAFF frame, first_mb_in_slice being the pair address |
| `--slice-pct P` | share of pairs after the first at which a new slice starts |
| `--field-pct P`, `--pcm-pct P`, `--i16-pct P` | shares of field pairs (50), I_PCM (15) and Intra16x16 (40) among random pairs and kinds |
| `--coded-pct P` | share of coded 8x8 blocks in coded_block_pattern and of residual blocks with levels (50), 0 for no coefficients and cbp chroma 0 |
| `--qp MIN:MAX` | range of SliceQPY and of QPY under random mb_qp_delta (20:36) |
| `--qp-deltas A:D,...` | mb_qp_delta D on macroblock address A (`last` for the last one) and 0 on every other, `none` for 0 everywhere, instead of random values |
| `--p-frames` | frames after the first are P frames, with `--refs`, `--skip-pct`, `--intra-pct` and `--mvd-max` as above and every P mb_type and sub_mb_type where the layout names a random kind |
| `--b-fields-over-frames` | with `--p-frames`, the frames are coded in the order I0 P2 B1 P4 B3 as MBAFF I and P frames and CABAC B field pairs, with `--bottom-first`, `--reorder` and `--direct` as above. A B field holds B_Skip, B_Direct_16x16, B_8x8 with four direct blocks, 16x16 partitions of either list or both and intra macroblocks |
| `--lead-plain D` | a CABAC frame picture that is not MBAFF (SPS 1, mb_adaptive_frame_field_flag 0) ahead of the MBAFF frames, Intra16x16 with mb_qp_delta 0 except D on its last macroblock. The first MBAFF frame is then an IDR picture as well, and `--frames 0` writes this picture alone |

The CABAC MBAFF frames take every ctxIdxInc of clause 9.3.3.1.1 from the
neighbours of clause 6.4.12.2, and a macroblock of another slice is not
available. mb_qp_delta reads the macroblock before it in decoding order,
which is the top macroblock of the same pair before a bottom macroblock and
the bottom macroblock of the previous pair before a top one, and nothing
before the first macroblock of a slice. Every slice has its own SliceQPY,
cabac_init_idc and filter controls. In P frames the skip flags of a pair
take the field flag inferred from the neighbouring pairs until the pair codes its own, and a pair of two
skipped macroblocks keeps the inferred flag. Intra 4x4, Intra16x16 and
chroma modes other than DC are chosen only where the samples they read are
available, and a residual block holds at most four levels of magnitude 3 or
less.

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
| `format_motion(record)` | the inter fields of a dump line |
| `H264Model::motion(i)` | motion store of DPB buffer i, empty when it holds no reference frame picture |
| `motion_store_bytes(motion, out)` | the defined bytes of one macroblock's motion store entry |
| `pred_luma_rect`, `pred_chroma_rect`, `weight_samples` | inter prediction arithmetic, `hv_inter_pred.h` |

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
| `inter_slices` | false | true decodes P and B slices of frame pictures instead of concealing them |
| `hw_cabac` | false | true lets `hw_decode_picture` decode CABAC descriptors |
| `hw_interlaced` | false | true lets `hw_decode_picture` decode field and MBAFF descriptors |

## JPEG

`hv::jpeg::hw_decode` decodes a baseline JPEG picture from its descriptor
as the hardware does. It reads and validates the descriptor, the
quantisation and Huffman tables and the single slice entry, and decodes
the bytes from the entry's data address to its end address. Each block
is decoded by the entropy decoder of `hv_jpeg.cpp`, dequantised with the
table that D_STD2 names for its component (`mq_dequant`), transformed by
`idct8x8` and level shifted as clip(residual + 128). The MCU grid is the
crop window rounded up to the MCU of the sampling, and the planes hold
the whole grid, so a concealed MCU at the right edge still finds its left
neighbour's last column. `planar_image` crops them to the image.

Every MCU gives one `MbRecord` in the form that the monitors compare:
kind `MB_INTRA_DCT` (9) or `MB_CONCEAL`, the MCU position, the restart
interval as `slice_num`, the levels in natural order as coefficient
blocks (quadrant 0 of every 8x8 block always counted as sent), the
residuals and the pixels, all in the block positions of the record table
of the Microarchitecture document, section "JPEG MCUs".

The specification leaves some points of error handling open. The model
takes these readings:

| Point | Reading |
| --- | --- |
| Errors | an invalid Huffman code, a coefficient index past 63, an MCU that needs a bit at or beyond the next marker or beyond the end of the data, and at the end of a restart interval another RST number, EOI or the end of the data |
| End of an interval | the search for the marker that ends a complete interval passes over data and markers other than RSTn and EOI, as the search after an error does, so bytes or a marker such as `FFE0` in front of the correct RSTn are not an error |
| Markers in the data | a marker is FF followed by a byte other than 00 and FF, with any FF fill bytes before it, so RSTn and EOI are markers as well as APPn, DHT, COM or a reserved code. The data before it ends at its first fill byte. Two or more FF bytes before 00 are no marker but end the data at their first FF in the same way, which is how NEXTBYTE (ITU-T T.81 clause F.2.2.5) reads them, and the searches pass over them |
| Current MCU | the MCU being decoded, which for a marker is the first MCU that needs a bit at or after it, or the last MCU of the interval when the marker that ends it is wrong |
| Resynchronisation | RSTn names the first restart interval after the current MCU's interval whose leading marker carries n, which is the modular reading of "after the current MCU" |
| Search start | the marker that ends the data in which the error was found, which is the marker itself when an MCU reaches it. A wrong RST number at the end of an interval is itself resolved by the resynchronisation rule, as the Microarchitecture document's section "Errors and resync" states for a search after a complete interval |
| Markers beyond the picture | an RSTn that names an interval after the last ends the search and conceals every MCU to the end of the picture, even when a correct RSTn follows |
| End of the search | EOI or the end of the data, after which the rest of the picture is concealed. Any other marker is passed over |
| Cut by the end address | a marker cut by the end address is not found, so a single FF in the last byte before it is data, and an MCU whose last bit lies in that byte is decoded. Two or more FF bytes there end the data at their first FF, as an FF followed by FF does anywhere |
| Concealed MCUs | from the MCU in error (or the one after the current MCU) up to the first MCU of the named interval, each counted once |
| Concealment | luma by the Intra16x16 DC rule over the MCU's rows of the left neighbour's last column, each chroma component by the chroma DC rule (one value per 4x4 block from its four left samples), 128 at the left edge |
| Padding | the bits after the last code of an interval are not checked |
| Records | `qp_y` and the loop filter controls are not compared, and the slot flags mark the first and last MCU of the picture, because one slice entry holds one slot |
| 4:2:0 chroma rows | ceil(CROP_HEIGHT/2), as for NV12 |

`hv_jpeg_model` and the top-level harness split a file into pictures
alike. A picture's data runs from the byte after its SOS segment to one
past its EOI, or to the next SOI when it has none, as a driver sets the
slice entry, so a marker inside the scan data is handed to the decoder.

`hv_jpeg_model` decodes a .jpg or MJPEG file through descriptors in a
memory image and compares each picture with ffmpeg's rawvideo output at
the picture's own sampling (`--yuv`, PSNR per plane) and with djpeg's PGM
or PPM (`--pnm`, with chroma repeated as `djpeg -nosmooth` does and the
JFIF colour equations). It also checks MCU and concealed counts, the
status and, for damaged pictures, that every MCU outside the damaged
restart intervals matches the undamaged picture (`--clean`, `--damaged`).
Every picture is also decoded by `decode_scan`, the scan decoder of the
hv_vld_mcu bench, which must conceal the same MCUs. Where an MCU of the
first picture ends inside a stuffed FF (`cut_after_stuffed_ff`), the
picture is decoded by both once more with its end address between that FF
and its 00, which tells the readings of a cut FF apart
(`cj_gray_noise_q100` and `cj_420_noise_q100` have such an MCU).
`make test_jpeg_model` runs it on every clip of
`dv/tests/cases/jpeg_clips.txt`.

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
| `hv_idct.h`, `hv_idct.cpp` | `idct8x8`, the 8x8 IDCT of MPEG-2, MPEG-4 and JPEG as the Microarchitecture document, section "8x8 IDCT", defines it (the MPEG-2 model calls it) |
| `hv_jpeg.h`, `hv_jpeg.cpp` | JPEG marker parse, block order and entropy decoder |
| `hv_jpeg_decode.h`, `hv_jpeg_decode.cpp` | JPEG descriptors, `hw_decode`, MCU records, resynchronisation and concealment |
| `hv_jpeg_model.cpp` | `hv_jpeg_model` |
| `hv_cabac.h`, `hv_cabac.cpp` | CABAC engine, context tables and `hv_cabac_selftest` |
| `hv_model_cabac.cpp` | CABAC slice data |
| `hv_model_mbaff.cpp` | MBAFF neighbours, inferred field flag, field views of references and the MBAFF loop filter |
| `hv_descriptor.h`, `hv_descriptor.cpp` | memory formats, `read_job`, `hw_decode_picture` and output writers |
| `hv_model_main.cpp` | `hv_model` |
| `hv_gen_pcm.cpp` | `hv_gen_pcm` |
| `hv_model_selftest.cpp` | `hv_model_selftest` |
| `hv_inter_pred_selftest.cpp` | `hv_inter_pred_selftest` |
| `hv_mq.h`, `hv_mq.cpp` | `mq_dequant`, the inverse quantiser of MPEG-2, MPEG-4 and JPEG |
| `hv_mpeg2.h`, `hv_mpeg2.cpp` | `mpeg2::Model`, slices, macroblocks, prediction, reconstruction and concealment |
| `hv_mpeg2_tables.cpp` | code tables of Annex B, scans and the default intra matrix |
| `hv_mpeg2_syntax.cpp` | `mpeg2::Driver`, headers, DPB buffers and display order |
| `hv_mpeg2_main.cpp`, `hv_mpeg2_selftest.cpp`, `mpeg2_edit.py`, `run_mpeg2_clips.sh` | `hv_mpeg2`, its self-test, the damaged streams and the clip run |
| `build.sh`, `run_intra_clips.sh`, `run_inter_clips.sh`, `run_cabac_clips.sh`, `run_field_clips.sh` | build and clip comparisons |
| `compare_mb_types.awk` | macroblock types of `hv_model` against `ffmpeg -debug mb_type` |

## Coverage

The model decodes CAVLC and CABAC I slices of 8-bit 4:2:0 and monochrome
frame and field pictures exactly. This covers every I macroblock type including
I_PCM, transform_size_8x8_flag, every intra prediction mode with its
availability rules, constrained_intra_pred_flag, scaling matrices, both
chroma QP offsets, transform bypass and the loop filter with every
disable_deblocking_filter_idc and offset. The driver handles POC types 0 to
2, frame and field reference marking and the reference lists of P and B
slices.

With `inter_slices` the model decodes CAVLC and CABAC P and B slices of
frame pictures exactly. This covers skip runs, every P and B macroblock and sub-macroblock
type, intra macroblocks in P and B slices, up to 16 references, long-term
references, spatial and temporal direct with either direct_8x8_inference_flag,
explicit and implicit weighted prediction and vectors far outside the
picture. Every clip of the four inter lists and of `cabac_pb_clips.txt`
matches ffmpeg byte for byte (in luma only for the monochrome streams).

With `inter_slices` the model also decodes MBAFF frames and field pictures.
Every clip of `mbaff_clips.txt` matches ffmpeg, with the hardware view
checked. It covers CAVLC and CABAC I, P and B slices, skipped pairs, both
direct modes, explicit and implicit weights, several slices,
constrained_intra_pred_flag and both field orders. So does every stream of
`field_clips.txt`, which covers CAVLC and CABAC P and B fields, both field
orders, explicit and implicit weights, both direct modes with co-located
fields of either parity, and frame and MBAFF frame pictures among field
pictures with co-located pictures of the other structure. The
`field_b_over_mbaff_*` streams and their CABAC forms place B fields over
MBAFF frames with field pairs, frame pairs and intra pairs, with
RefPicList1[0] of the current field's parity or of the other one. With
the other parity the entry of RefPicList1[0]'s parity gives output that
differs from ffmpeg's in every one of them, so the streams check the rule
of clause 8.4.1.2.1 that takes the current field's own parity. No stream has a
frame macroblock whose co-located field pair is equally far from it in
order count, so the tie rule of that choice is not checked. Concealed
macroblocks of MBAFF frames are placed as frame macroblocks.

4:2:2 and 4:4:4 and bit depths above 8 are not modelled. Of the parse stage's cycle limit per macroblock only the bin
count of CABAC macroblocks is checked.

## MPEG-2 model

The MPEG-2 model (`hv_mpeg2*.cpp`, namespace `hv::mpeg2`) decodes Main
profile 4:2:0 streams of ITU-T H.262 as the block will. `mpeg2::Driver`
parses the sequence header and extension, the quant matrix extension, the
GOP header, the picture header and the picture coding extension, and turns
each picture into an `mpeg2::Job`, which holds what the picture's
descriptor carries. It places frames in DPB buffers 0 to 2, names the
forward and backward references and the concealment reference (the
forward reference, or the previous reference frame of an I picture), and
gives the display order through `output_after`: an I or P frame is output
once the next I or P frame is decoded, a B frame as soon as it is decoded.
The slice entry covers the picture data from the first slice start code to
the next start code that is not a slice or the end of the stream.

`mpeg2::Model::decode_picture` reads only the bytes of the slice entry and
finds the slices itself. Slice headers, the macroblock layer of clause 6.2.5
and the decoding process of clause 7 are modelled for frame and field
pictures: address increments with escape and stuffing, the macroblock
types of I, P and B pictures, frame and field motion types, dct_type,
vectors with f_code and their predictors, dual prime, 16x8 prediction,
concealment motion vectors, coded_block_pattern, intra DC with its
predictor resets, tables B.14 and B.15 with escape, both scans, skipped
macroblocks with the rules of P and B pictures, and the vertical position
extension of pictures over 2,800 lines (taken from HEIGHT_MBS above 175,
because the descriptor carries no vertical_size). Levels go through
`mq_dequant` and `idct8x8`. Half samples use `pred_chroma_rect` at phases 0
and 4, which gives the MPEG table exactly for luma and chroma, and the
average of two predictions is `weight_samples` without weights. Reference
samples outside the picture are the edge samples. In the second field of a
frame whose first field is a reference, a P field reads a field of the
other parity (also for dual prime) from its own target buffer, which is
the fix of DR-21 in the design review.

A skipped macroblock of a B picture keeps the directions of the macroblock
before it and is predicted by frame prediction (field prediction of its
own parity in a field picture) with the vector predictors, as ffmpeg
decodes it. With the previous macroblock's motion type and vectors
instead, the minimum PSNR of the 1920x1088 interlaced clip falls from
72.37 to 56.37 dB and the writer's interlaced frame pictures fail.

The errors are an invalid code, a macroblock address beyond the slice's
row or the picture, a quantiser_scale_code of 0, an f_code outside 1 to 9
for a coded vector, a slice start code whose first macroblock is not after
the current one, an escape level of 0 or -2048, a coefficient past
position 63, an intra DC outside the precision's range and data past the
end of the entry. The rest of the slice is discarded. The search restarts after the slice's own start
code, so a start code in corrupted data is found as well, and the
macroblocks up to the next accepted slice (or the end of the picture) are
concealed and counted. A concealed macroblock is a copy of the co-located
macroblock of the concealment reference (the same field for a field
picture), or without one the Intra16x16 DC rule of luma and the DC rule of
chroma from the left neighbour alone (per four rows in chroma), and 128 in
the first column.

`records()` gives one `MbRecord` per macroblock in the layout of the
Microarchitecture document, sections "Macroblock records" and "JPEG MCUs",
and `on_mb` is called with each record in decoding order, once it is
reconstructed or concealed.
Intra macroblocks have kind `MB_INTRA_DCT` (9, `mpeg2::MB_INTRA_DCT`),
others `MB_P`, `MB_B`, `MB_P_SKIP`, `MB_B_SKIP` or `MB_CONCEAL`, and `qp_y`
holds quantiser_scale_code and `cbp` coded_block_pattern as the standard
codes it (block 0 in bit 5). `first_in_slice` is set on the first
macroblock after each slice header that is decoded, which the top-level
monitors compare with the record's flag. It records a value only and
changes nothing that is decoded.

| Field | MPEG-2 contents |
| --- | --- |
| `coef` | levels in natural order, each 8x8 block as four 4x4 quadrants (luma `b8` in blocks `4*b8` to `4*b8+3`, Cb in 19 to 22, Cr in 23 to 26), the intra DC as dc_dct_pred plus the differential |
| `coef_sent` | quadrant 0 of every coded block and the other quadrants with a non-zero level |
| `res`, `res_sent` | the IDCT output of every coded block in the same quadrants (luma 0 to 15, Cb 16 to 19, Cr 20 to 23), in the block's own rows, so field lines for dct_type 1 |
| `pix` | the reconstruction in picture order, frame rows in a frame picture and field rows in a field picture |
| `mv`, `ref_pic` | per 4x4 block and list, half-sample vectors with vertical field lines in field prediction, and the DPB index with the parity in bits 6:5 (1 top, 2 bottom) for a field reference |

Where a macroblock has two vectors per list (field prediction in a frame
picture, 16x8 in a field picture), blocks 0 to 7 carry vector 0 (the top
field or the upper half) and blocks 8 to 15 vector 1. Dual prime carries
the same-parity vector in list 0 and the opposite-parity vector in list 1,
which is how a `PRED_DUAL_PRIME` command names them. `info()` holds the
syntax beside each record (`mpeg2::MbInfo`): macroblock_type, motion type,
dct_type, vectors and field selects as decoded, the derived dual-prime
vectors and the levels of the six blocks.

The descriptor functions are in `hv_descriptor.cpp`.
`serialise_mpeg2_job` writes the 128-byte D_QUANT table (intra, then
non-intra, raster order), the one slice entry (E_SLICE[7:2] the first
slice's quantiser_scale_code, first macroblock 0) and the descriptor with
D_STD0 and D_REFS. `read_mpeg2_job` reads it back with the validation rules
of the Interface Specification, section "Validation", the D_COLOC rule
included, and completes a D picture (D_STD0[1:0] 3) with UNSUPPORTED. The D
picture is checked after validation, because DESC_ERROR ranks above
UNSUPPORTED, and it reports no macroblock.
`hw_decode_mpeg2_picture` decodes a picture from its descriptor as the
block does and writes its NV12 and tiled output like `hw_decode_picture`.
A prediction from a forward or backward reference not below N_DPB is
served samples of 128 and completes the picture with FENCE_ERROR. An index
that no prediction reads is not an error, so an I picture, or a second P
field that predicts only from its first field, completes as usual
whatever D_REFS names. D_STD0[10] marks the second field of a frame whose
first field is a reference. A slice entry that does not lie inside D_BS_ADDR
and D_BS_LEN is not read, and every macroblock of the picture is
concealed.

| Program | Use |
| --- | --- |
| `hv_mpeg2 in.m2v [--out out.yuv] [--compare ref.yuv --min-psnr DB] [--descriptors] [--allow-errors] [--dump-mbs N] [--expect-row F R gray\|left\|N]... [--row-floor DB] [--quiet]` | decodes a stream in display order, cropped to yuv420p, and compares each frame with a reference by the PSNR of each plane |
| `hv_mpeg2_selftest` | checks the code tables for prefix-free codes, the scans, the descriptor words against values worked out by hand, the read-back, the validation (D_COLOC and D pictures included), gray concealment, and FENCE_ERROR only for a reference that a macroblock reads |
| `hv_mpeg2_gen --out out.m2v [options]` | writes a random conforming stream with what ffmpeg's encoder does not write, see below |
| `mpeg2_edit.py in out op picture slice [arg]` | damages one slice of a stream (drop, repeat, quant0, row, zero_address, escape, truncate), or sets f_code[0][0] of a picture (`fcode`) |

`hv_mpeg2` exits non-zero when a frame is below the floor, the frame count
differs from the reference, `on_mb` does not report every macroblock once
in address order, a sample of a record's pixel blocks differs
from the decoded picture or, in an intra macroblock, from its residual
blocks placed by dct_type, or (without `--allow-errors`) a picture has an
error or a concealed macroblock. `--expect-row F R gray` requires every
sample of macroblock row R of output frame F to be 128, `--expect-row F R
N` requires that row to be within `--row-floor` of the same row of frame N
of the reference, and `--expect-row F R left` compares it with frame F of
the reference in which the macroblocks that the model concealed are
replaced by the DC rule from their left neighbour. It prints a `features`
line naming what the stream exercised (for example `field_dct`,
`field_motion`, `intra_vlc`, `alternate_scan`, `q_scale_type`, `dc10`,
`intra_matrix`, `skipped`, `skipped_b`, `bidirectional`,
`second_field_opposite`, and `first_field_opposite` for a P field that is
not a second field and predicts from the other parity).

The stream writer `hv_mpeg2_gen` codes frames as I, P and B frames in
GOPs, each frame as a field pair or a frame picture, with random syntax in
every picture: intra_dc_precision, q_scale_type, intra_vlc_format,
alternate_scan, concealment_motion_vectors, f_codes, up to three slices per
row with extra_information_slice, quantiser changes, every macroblock type,
motion type and dct_type, dual prime in P pictures, skip runs (up to the
last macroblock of a slice) and a loaded intra matrix. The first frame is
an I/P field pair, and later reference frames are P/P pairs, so second
fields predict from the first field. Levels and quantisers are kept small,
so that no coefficient saturates and no residual leaves the range of a
16-bit IDCT, because ffmpeg saturates neither. Every prediction lies inside
its reference, because ffmpeg leaves a block with a vector outside the
picture unpredicted, so vectors far outside the picture cannot be checked
against ffmpeg. In the second field of the first frame every prediction
uses the first field, because there is no earlier reference.

| Option | Effect |
| --- | --- |
| `--size WxH` | picture size, whole macroblocks (rows of 32 lines for interlaced streams) |
| `--frames N`, `--gop N`, `--b-frames N` | frames, GOP length (15) and B frames between references (2) |
| `--progressive` | a progressive sequence of frame pictures |
| `--field-pct P` | share of frames coded as field pairs (100), the rest as frame pictures |
| `--bottom-first` | bottom field first |
| `--dual-prime-pct P` | share of dual prime among the motion types of P pictures, for streams without B frames |
| `--skip-pct P`, `--intra-pct P` | shares of skip runs and of intra macroblocks in P and B pictures |
| `--large-fcode-pct P` | share of f_codes of 7 to 9 |
| `--slices-per-row N`, `--seed S` | most slices in a row (3) and the random seed |
| `--display WxH` | horizontal_size and vertical_size below the coded size, which must round up to it |
| `--matrix-pct P` | a loaded non-intra matrix in the sequence header, and a quant_matrix_extension with new intra and non-intra matrices in this share of the pictures |

`make model_mpeg2`, part of `make test`, runs `dv/model/run_mpeg2_clips.sh`.
It encodes every clip of `dv/tests/cases/mpeg2_clips.txt` with ffmpeg's
mpeg2video encoder from lavfi sources, or writes it with `hv_mpeg2_gen`
where the line holds the writer's options, decodes it with ffmpeg and with
`hv_mpeg2 --descriptors`, which decodes every picture through
`hw_decode_mpeg2_picture` and compares the NV12 output that it wrote, and
fails a clip when a frame of any plane is below 45 dB, when a feature
listed for the clip is missing from the stream, or when the model reports
an error. ffmpeg uses its own IDCT, so the
outputs are not expected to be equal. It then runs the damaged streams of
`dv/tests/cases/mpeg2_error_cases.txt`, made from those clips, and requires
the listed concealed count, at least one reported error and, for a stream
whose count is 0, 45 dB against ffmpeg's decoding of the undamaged clip.
Where the list names a row, the concealed row must be gray (an I picture
without a concealment reference), within 45 dB of the same row of the
concealment reference as ffmpeg decoded it, or, for a slice cut after its
first macroblock, within 45 dB of the DC rule applied to ffmpeg's samples
of the decoded left neighbour.

| Clips | Minimum PSNR |
| --- | --- |
| progressive, 48x48 to 352x288, 15 and 30 frames, `-g 15 -bf 2` | 61.90 to 65.95 dB |
| interlaced with ildct and ilme, top and bottom field first, 176x144 to 720x576 | 64.69 to 66.91 dB |
| intra_vlc, alternate_scan, non_linear_quant, intra DC precision 8, 9 and 10, custom matrices, all of them together | 63.57 to 65.70 dB |
| 1920x1088 progressive and interlaced | 72.27 and 72.37 dB |
| 4096x2304 (4 frames) and 64x2880 with the vertical position extension | 77.11 and 67.08 dB |
| `hv_mpeg2_gen`: field pairs, frame pictures of interlaced streams, dual prime in frame and field pictures, both field orders, progressive, a display size of 171x100, matrices changed per picture, GOPs of two frames | 64.40 to 67.78 dB |

The run (33 clips and 20 damaged streams) took 60 to 62 s of CPU time and
48 to 51 s with two jobs, `build.sh` included.

Not covered yet:

- Vectors far outside the picture are modelled with edge samples, but no
  stream checks them, because ffmpeg does not predict such blocks.
- The vector range error is checked by its count range only, and no
  concealed row of a field picture has its samples checked.
- The vertical position extension is read for HEIGHT_MBS above 175, which
  differs from the standard's vertical_size above 2,800 for interlaced
  sequences of 2,785 to 2,800 lines.
- MPEG-1 streams, 4:2:2 and 4:4:4 and D pictures are rejected by the
  driver, and the scalable extensions are ignored.
