# Hahndorf-VDEC

Hahndorf-VDEC is a 16-stream video decoder IP block in SystemVerilog for
ASAP7 at 425 MHz. Software parses the headers above slice data and places
picture descriptors in per-stream rings in memory. The block reads the
slice data over its AXI4 master, decodes macroblocks on one shared
pipeline and writes the pictures back to memory. An APB4 slave holds the
registers and one interrupt signals completions.

```
            APB4                                       AXI4 (40-bit address, 128/64-bit data)
             |                                                       |
          hv_cmd ---- descriptors, tables, slices ----------> hv_mif (arbiter, width adapter, write fence)
             |                                                 ^      ^       ^
             v                                                 |      |       |
  hv_bsf -> hv_vld -> hv_itq -> hv_ipred (+ reconstruction) -> hv_dbf (+ writer)
     (parse stage,     |             ^                \
      CAVLC and        v             |                 `--- hv_nbr (upper-row context, motion store,
      hv_cabac)     hv_mvp -> hv_mcf (reference cache) -> hv_interp       co-located motion)
```

The specification is in `doc/`: `interface.rst` (ports, registers,
memory formats, errors), `microarch.rst` (records and handshakes between
units, memories) and `design_review.rst` (the review findings and the
tests that cover them). The register map is also in `include/hv_regs.h`,
which the testbench's driver includes.

## Builds

| Build | AXI data | Standards decoded at the top level | File list |
|---|---|---|---|
| full | 128 bits | H.264 CAVLC and CABAC I, P and B frame, field and MBAFF pictures, MPEG-2 Main profile I, P and B frame and field pictures, baseline JPEG (gray, 4:2:0, 4:2:2, 4:4:4) | `rtl/hv_full.f` |
| avc | 64 bits | H.264 CAVLC and CABAC I, P and B frame, field and MBAFF pictures, baseline JPEG (gray, 4:2:0, 4:2:2, 4:4:4) | `rtl/hv_avc.f` |

## Features that work now

- H.264 High profile frame pictures, 4:2:0 and monochrome, from 48 to
  4096 pixels wide and high, in CAVLC and CABAC: every intra macroblock
  type including I_PCM, the 8x8 transform, scaling matrices, constrained
  intra prediction, QP 0 to 51 with both chroma offsets, any slice
  layout and the loop filter with all its controls.
- P and B slices: every partition and sub-partition shape, P_Skip,
  B_Skip, spatial and temporal direct, 1 to 16 references per list,
  long-term references, explicit, implicit and default weighted
  prediction, quarter-sample luma and eighth-sample chroma interpolation
  through a 16 KB reference cache, the motion store of reference
  pictures and the co-located read of B pictures, also in pictures that
  mix P and B slices.
- Interlaced streams (S_CFG.INTERLACED) with field pictures of either
  parity, frames whose second field refers to the first, MBAFF frames
  and progressive frame pictures between them, all stored
  field-separated in the DPB buffers: field references with their
  parity, the vertical chroma offset between fields of opposite parity,
  temporal and spatial direct over field, frame and MBAFF co-located
  pictures, implicit weights and temporal scaling from field order
  counts, up to 32 references per list in field slices and field
  macroblocks, the field scan and CABAC field contexts, the loop filter
  rules of field pictures and the mixed frame and field edges of MBAFF
  pairs, the motion store at its interlaced placement and NV12 output of
  the two fields into one image.
- MBAFF frames: mb_field_decoding_flag in CAVLC and CABAC with its
  inference, the pair neighbours of every unit (nC, CABAC context
  increments including refIdxZeroFlagN, vector prediction with the
  vertical component and reference index scaled between frame and field
  pairs, direct modes with the MBAFF co-located rules), intra prediction
  from the rows that the neighbour tables name, and both macroblocks of
  each pair above held in the row scratch for the loop filter and vector
  prediction.
- Baseline JPEG in both builds: gray, 4:2:0 (MCU 16x16), 4:2:2 (16x8)
  and 4:4:4 (8x8) pictures up to 4096x2304 with one to four quantisation
  tables, default or optimised Huffman tables and restart intervals in
  MCUs or rows. hv_cmd writes the quantisation and Huffman tables over
  the table-write bus and derives the MCU grid from the crop window,
  hv_vld decodes the MCUs (hv_vld_mcu, hv_vld_jpeg) with the marker
  search of hv_bsf, hv_itq dequantises and transforms them with the
  shared IDCT, and hv_dbf writes them unfiltered in raster form at their
  own sampling. Damaged data (wrong or lost RST markers, an RSTn that
  names an interval after the last, early EOI, other markers inside the
  scan data, truncation, invalid codes, coefficient indices past 63) is
  concealed from the left neighbour and counted. JPEG and H.264 streams
  mix on one engine, with engine reset and close and reopen.
- Output is bit-exact to the reference model, and to ffmpeg where the
  case names its clip, on every case of the top-level list that is not
  a known failure (see the known issues),
  including the first pictures of both streams of the requirements'
  usage command (`usage_t720_cam_pics3`).
- Tiled output into DPB buffers and NV12 raster output with cropping.
- 16 streams with descriptor rings, doorbells, round-robin scheduling,
  descriptor and table prefetch, reference tables loaded per slice,
  completion FIFOs, the interrupt, close and reopen, and the engine
  reset, on intra, P/B and field streams.
- Descriptor validation, the write fence, AXI error handling on every
  read client (ARID 0 to 4) and the write path, and concealment of
  damaged, truncated and backward slices with the concealed count
  reported. Concealed macroblocks are copied from the descriptor's
  concealment reference when it names one, and DC predicted otherwise.
  The reference cache is emptied by hv_cmd's invalidate strobe before
  every picture, and a reference of a DPB entry that is not assigned
  reads no memory and completes the picture with FENCE_ERROR.
- hv_bsf holds a registered window of four 32-bit words refilled in
  whole words, and the consumer in hv_vld keeps the bit offset into it.
  hv_bsf also finds JPEG markers, which the JPEG parse stage uses, and
  MPEG-4 start codes and resync markers (unit level, no parser uses
  them yet).
- MPEG-2 Main profile in the full build: I, P and B frame pictures and,
  in streams opened with S_CFG.INTERLACED, top and bottom field pictures
  of either order, from 48 to 4096 pixels wide. Frame pictures with
  field and dual-prime prediction also decode in streams opened without
  S_CFG.INTERLACED, whose buffers are stored in frame order, because
  hv_mcf serves a field access to such a buffer from the rows of its
  parity. hv_cmd reads the picture
  coding extension from D_STD0 and D_REFS and writes the two quantiser
  matrices of every picture. `hv_vld_m2` inside hv_vld finds the slices
  and parses the macroblocks (both coefficient tables, zigzag and
  alternate scan, skipped macroblocks, slices starting mid-row),
  `hv_mvp_m2` inside hv_mvp decodes the vectors (frame, field, 16x8 and
  dual-prime prediction, concealment vectors, second fields reading the
  first field from the target buffer), hv_interp predicts at half-sample
  accuracy, hv_itq dequantises with both matrices, q_scale_type and the
  mismatch control and transforms with the shared IDCT, hv_ipred
  reconstructs with field DCT, and hv_dbf writes the pictures unfiltered,
  tiled and in NV12. Damaged slices are concealed from the concealment
  reference or by DC from the left. MPEG-2, H.264 and JPEG streams mix
  on one engine, with engine reset and close and reopen. The avc build
  completes MPEG-2 descriptors with UNSUPPORTED.
- The MPEG-4 mode of `hv_itq_mq` is built and tested at unit level only.

The reference model (`dv/model`) decodes CAVLC and CABAC I, P and B
pictures bit-exact to ffmpeg on every clip of its lists, frame, field
and MBAFF pictures included (`dv/model/run_field_clips.sh` for the
interlaced lists).

## Measured results

The top-level figures come from `make test_top` or `make perf`, with the
case named.

| Quantity | Result | Target |
|---|---|---|
| Cycles per macroblock, usage clip t720 (1280x720 CABAC B, AXI latency 60 to 300, `usage_t720`, `make perf`) | 160.7 | at most 400 |
| Cycles per macroblock, 3840x2160 CABAC B clip, 3 pictures (`target_b2160`, `make perf`) | 159.4 | at most 434 |
| Cycles per macroblock, 352x288 CAVLC B clip (`target_b352_scroll`, `make perf`) | 134.7 | at most 400 |
| Reference bytes per output pixel over the B pictures of the same three clips, `make perf` | 2.80, 2.58, 2.88 (clip totals 2.05, 1.36, 2.35) | at most 3.0 |
| Mean reference read burst, same three clips, `make perf` | 7.76, 9.79, 6.72 beats | at least 4 |
| Short forms in `test_top` (`usage_t720_pics5`, `target_b2160_pics1`, `target_b352_scroll_pics5`): cycles per macroblock, B-picture reference bytes per pixel | 165.0 and 2.82, 169.6 (I picture only), 134.2 and 2.49 | |
| Stream switch, last write response to next slice-data read | 76 to 77 cycles on intra streams, 1,420 at most with P/B table loads (`field_frames_explicit`, AXI latency 200 to 300) | at most 2,000 |
| Cycles per macroblock, CAVLC B clips of libx264 (`inter_b*`) | 99.3 to 119.4 | |
| Cycles per macroblock, 1280x720 CAVLC intra (`clip_hd720_slice40`) | 102.3 | |
| Cycles per macroblock, 1280x720 CABAC intra at 150 bytes per macroblock (`cabac_hd720_q16_rate`) | 1,672.8 | |
| Cycles per macroblock, field pictures of 176x128 and 1920x64 (`field_b176_temporal_nv12`, `field_pb1920_nv12`, `cabac_field_pb1920`) | 140.6, 99.9, 254.0 | |
| Cycles per macroblock, MBAFF frames of 176x144 and 1920x64 (`mbaff_b176_temporal_nv12`, `mbaff_b1920`, `cabac_mbaff_b1920`) | 143.7, 114.0, 147.6 | |
| hv_itq, every block coded (I4x4, I8x8, I16x16), `unit_itq` | 77, 108, 85 cycles | at most 300 |
| hv_ipred, worst intra 4x4 / bi-predicted 16x16 / MBAFF intra macroblock, `unit_ipred` | 91 / 31 / 91 cycles | at most 300 |
| hv_itq, MPEG-2 intra macroblock with 6 coded blocks, `unit_itq` | 80.0 cycles | at most 300 |
| hv_ipred, worst MPEG-2 macroblock of the model's streams, `unit_ipred` | 31 cycles | at most 300 |
| hv_dbf, tiled / NV12 / field picture / MBAFF frame with NV12, `unit_dbf` | 89.6 / 95.7 / 95.5 / 112.6 cycles | at most 300 |
| hv_vld, intra 4x4 with all 384 coefficients, `unit_vld` (three seeds) | 267 to 270 cycles, 288 at most | at most 300 |
| hv_vld, intra 4x4 with every block coded, `unit_vld` | 189 to 207 cycles, 304 at most | at most 300 |
| hv_vld, B_8x8 of bi-predicted 4x4 blocks, every block coded, `unit_vld` | 254 to 275 cycles, 377 at most | at most 300 |
| hv_cabac, bins per cycle inside coefficient blocks, `unit_cabac` | 1.000 | 1 |
| hv_cabac, slice start (context initialisation), `unit_cabac` | 60 cycles | about 64 |
| hv_mvp, bi-predicted 16x16 / 4 x 8x8 / 16 x 4x4 / B_Skip temporal, `unit_mvp_perf` | 9 / 30 / 114 / 194 cycles | at most 300 |
| hv_interp, bi-predicted 16x16 / 4 x 8x8 / 16 x 4x4, `unit_interp` | 60 / 80 / 224 cycles | at most 300 |
| hv_mvp_m2, MPEG-2 bi-predicted frame prediction / field prediction in a frame / dual prime in a frame / bi-predicted 16x8 in a field, each further macroblock, `unit_mvp_m2_perf` (the same through hv_mvp in `unit_mvp`) | 7 / 12 / 12 / 12 cycles | at most 300 |
| hv_interp, predicted luma samples per cycle on 8x8 partitions, `unit_interp` | 9.1 | at least 8 |
| hv_mcf, rows per cycle on 13x13 rectangles (two 13-sample rows per transfer), `unit_mcf` | 1.86 | at least 8 samples per cycle |
| hv_mcf, rows per cycle of field accesses to a buffer stored in frame order, 21x13 / 13x13 / 9x9 rectangles, `unit_mcf` | 1.00 / 1.00 / 1.00 | at least 8 samples per cycle |
| hv_mcf, bi-predicted 16 x 4x4 with every line a hit, `unit_mcf` | 224 cycles | at most 300 |
| hv_itq_idct, IEEE 1180 over 6 x 10,000 blocks, `unit_idct`: peak error, worst per-coefficient and overall mean square error, worst per-coefficient and overall mean error | 1, 0.0149, 0.0123, 0.0036, 0.00023 | 1, 0.06, 0.02, 0.015, 0.0015 |
| hv_itq_idct and hv_itq_mq, cycles per 8x8 block without stalls, `unit_idct`, `unit_mq` | 8.04, 8.01 | |
| hv_vld_jpeg, symbols per cycle over whole pictures without stalls, `unit_jpeg` | 0.867 (16.02 cycles per block) | one symbol per cycle inside a block |
| hv_vld_m2, cycles per macroblock over the pictures without stalls, `unit_vld_m2` (seed 1) | 38.7, 340.1 over the intra pictures at q 1 with noise | at most 300 |
| Cycles per MCU, 1920x1080 4:2:2 JPEG, AXI latency 60 to 300 (`jpeg_cj_422_1080`, `avc_jpeg_cj_422_1080`, `run_top.sh`) | 124.6 full, 127.8 avc | |
| Cycles per MCU, 640x360 4:2:0 JPEG beside the usage clip t720, AXI latency 60 to 300, the whole usage command (`usage_t720_cam`, a `make perf` case run alone with `run_top.sh`) and its first three pictures (`usage_t720_cam_pics3`) | 183.6 over 15 pictures (H.264 stream 160.6 per macroblock), 182.8 (168.4) | |
| Cycles per MCU, 4096x2304 4:4:4 JPEG (147,456 MCUs), AXI latency 60 to 300 (`jpeg_cj_444_2304`, a `make perf` case run alone with `run_top.sh`) | 63.7 (9.40 million cycles, 22.1 ms at 425 MHz) | |
| Cycles per macroblock, MPEG-2 1920x1088 I, P and B pictures / intra pictures with NV12, AXI latency 60 to 300 (`mpeg2_p1920_1088`, `mpeg2_i1920_1088_nv12`, `make perf`) | 80.1 / 248.7 | |
| Top-level cases, `test_top` in `make ci` | 614 pass, 2 known failures (the ffmpeg JPEG sampling cases), 1,782 s of simulation CPU time | |
| JPEG top-level cases in both builds, `run_top.sh` on every case whose name contains `jpeg` (131 cases, the `make perf` case `jpeg_cj_444_2304` run alone) | 129 pass, 2 known failures (`jpeg_ff422`, `jpeg_ff444`), 505 s of simulation CPU time, of which 320 s in `jpeg_cj_444_2304` | |
| Mutants (deliberate test bugs), all twelve units in the run, `mutants` in `make ci` | 73 of 73 run killed, 4 proved equivalent, 1 waived (78 rows) | every one killed or proved |
| `make synth SYN_JOBS=4 SYN_CORES=1` from an empty `build/syn`, on a machine shared with simulations (load 2.6 to 15.2) | 1 h 24 min 20 s wall, 210 min of synthesis CPU time, 4.71 GB in the largest synthesis process (hv_dbf_filt), 6.7 GB in each linked run | |
| `make ci` through `.ci/run` on a clean clone with an empty HOME, 8 cores | 20 min 57 s wall on the current RTL and tests (an earlier run on the RTL before took 13 min 20 s and 6.6 GB of disk at most in the clone) | under 20 minutes on 8 cores, and under 75 minutes with `CI_JOBS=2` |
| `make ci` through `.ci/run` on a clean clone with an empty HOME, limited to 2 cores with `taskset` while other work ran on the other cores, on the RTL and test list before the frame-order field access and its cases | 55 min 41 s wall | under 75 minutes with `CI_JOBS=2` |

`make perf` (`HV_TEST_JOBS=3`, 10 min 28 s on 8 cores) passed its five
H.264 and JPEG cases and gave the `make perf` figures above. It ran on
the RTL before the co-located rule of field pictures over MBAFF field
pairs was changed, which its frame clips do not reach. Its two MPEG-2
cases were run alone on the current RTL with `run_top.sh` and pass; the
whole `make perf` was not run again.

Timing before placement at the slow corner, 2,353 ps period with 200 ps
setup uncertainty, is in `syn/README.md` with its make targets. The
whole design meets it by +206.4 ps in the full build and +161.9 ps in
the avc build with no failing endpoint (`make synth` on the current RTL,
with the netlists of every unit but hv_mcf taken from a whole run from
an empty build folder on the RTL before the change of hv_mcf, which gave
the same two figures). Every unit run of `make synth` meets it, the closest being
hv_dbf_filt by +71.0 ps and hv_vld by +131.7 ps (+135.5 ps in the avc
build), and hv_dbf with its four blocks linked meets it by +204.0 ps.
The avc build links its own netlists of hv_vld, hv_cmd, hv_mif, hv_mvp,
hv_itq and hv_ipred, those of hv_vld, hv_mvp, hv_itq and hv_ipred made
with `MPEG2_EN` 0, and the linked timing stops when a black box's
parameters differ from those of its netlist (`make syn_param_check`).

The layout flow (`make pnr`, described in `syn/README.md`) places and
routes each unit on its own. hv_bsf, hv_mif_full, hv_mif_avc,
hv_dbf_nv12 and hv_dbf_out are laid out and pass with every net routed,
no router violation and no negative setup or hold slack at either
corner. The larger units are not laid out (see the known issues). The
netlist of `make synth` leaves reset in Icarus with every control output
known in both builds (`make gl_reset`), and passes the top-level case
`clip_i48_q26` in Verilator (`make gl_test`).

## Known issues

- `make pnr` fails. Of the 20 unit designs that `make synth` runs on
  its own, only hv_bsf, hv_mif_full, hv_mif_avc, hv_dbf_nv12 and
  hv_dbf_out (13,062 to 24,011 cells) are laid out, and they pass every
  check of the layout: every net routed, no router violation, and no
  negative setup or hold slack at WC or BC (`make pnr_check`, figures in
  `syn/README.md`). The other fifteen have 56,770 to 320,221 cells.
  hv_dbf_wr, the smallest of them, was started, and its clock tree
  stage stopped when the hold repair reached the resizer's limit on
  buffers with 13,786 inserted and hold still failing by up to 244.8 ps
  at the fast corner (9,211 endpoints failed before the repair, most of
  them on its 10,890 input bits and its reset pins, whose 50 ps minimum
  delay lies far below the clock insertion delay). The repair of that
  stage also left one setup endpoint at -10.8 ps. The
  detailed route of the others would need 23 to 84 GB by the estimate
  of `make pnr`, so on a 24 GB machine hv_ipred_full and hv_ipred_avc
  (23 GB) are started in the serial pass and the rest fail at once
  without a layout. Their best figures are those of `make synth`. No
  form of these units at reduced sizes is built, no unit is split into
  blocks for layout, and the cells that `hv_top` and `hv_dbf` hold
  between their units are not laid out.
- Not built: MPEG-4 Simple profile, TRANSFORM_BYPASS, H.264 4:2:2 or
  4:4:4, and MPEG-2 in the avc build. Their descriptors complete with
  UNSUPPORTED. No MPEG-4 AC/DC prediction is built, an `MB_INTRA_DCT` record of an
  MPEG-4 picture takes the JPEG quantiser in hv_itq, and the MPEG-4
  data-partitioning cursors of hv_bsf are not built.
- hv_vld_m2 decodes one symbol per cycle, so a macroblock of more than
  about 270 coefficients exceeds the stage budget of 300 cycles. The
  intra pictures of the 176x144 stream at q 1 with noise take 340.1
  cycles per macroblock and 402 at most (`unit_vld_m2`, seed 1). Its unit run
  meets 425 MHz by 62.9 ps (`synth_unit UNIT=vld_m2`), with +74.1 ps on
  the path from the view to `m2_consume_bits`. That margin is small:
  runs on earlier forms of the same logic, with priority cases in the
  code tables, ranged from +28.1 to -77.0 ps on that path.
- `unit_vld_m2` does not reach the parse cycle limit, does not start a
  picture at a bit offset other than 0, and alters pictures only in the
  eight ways listed in the microarchitecture document. No stream of the list has
  macroblock_stuffing of its own.
- No unit bench switches one hv_mvp between H.264 and MPEG-2 pictures.
  `unit_mvp` runs the H.264 streams and the MPEG-2 streams on two
  separate builds of hv_mvp, and only the mixed top-level cases
  (`mpeg2_mixed_h264`, `mpeg2_mixed_inter`, `mpeg2_mixed_jpeg_h264`)
  switch it.
- The MPEG-2 streams of `unit_itq` and `unit_ipred` have no picture with
  intra_dc_precision 3 (11 bits), which Main profile does not allow.
  hv_itq_mq handles it, and `unit_mq` covers it on its own.
- JPEG pictures whose sampling factors do not match the MCU of the
  descriptor's sampling cannot be described. ffmpeg's mjpeg encoder
  writes 4:2:2 with factors 2x2, 1x2, 1x2 and 4:4:4 with 1x2 for every
  component, so `jpeg_ff422` and `jpeg_ff444` are known failures, and
  the JPEG 4:2:2 and 4:4:4 cases use cjpeg's pictures.
- A wrong RST number at the end of a restart interval is resolved by the
  resynchronisation rule of the specification, which takes it as the
  start of a later interval. The data after it is then decoded in that
  interval, and the next correct marker resumes decoding eight intervals
  early, so after one damaged marker byte the later intervals show the
  data of earlier ones (`jpeg_bad_wrong_rst`: 40 of 120 MCUs concealed,
  and every interval from number 13 on shows the data of the interval
  eight before it).
- JPEG pictures with chroma slow down with the memory latency while gray
  pictures do not (`cj_422_default` 87.7 and 140.9 cycles per MCU at AXI
  latency 1 to 40 and 60 to 300, `cj_gray_600` 40.1 and 40.5). The
  burst counts point at the eight write bursts that hv_mif keeps
  outstanding, because the raster writer sends bursts of about 64 bytes
  (4 to 7 per MCU with chroma, one for gray). This was worked out and not
  traced, and no JPEG rate target is set.
- The unit runs of hv_vld, hv_nbr and hv_mvp have hold slacks of
  -2.3 ps (`make synth`), -1.9 and -0.6 ps (-1.9 ps in `hv_mvp_avc`,
  `synth_unit`), each from a flop straight into a macro input, before
  any clock tree or hold repair.
- hv_vld_jpeg decodes 0.867 symbols per cycle over whole pictures: each
  block starts with a cycle that only finds the code length, and a code
  that runs past the 32 bits in view takes a cycle of its own. Its unit
  run meets 425 MHz by only 59.8 ps (`synth_unit UNIT=vld_jpeg`), and
  hv_vld_mcu, which holds it, by 29.3 ps (`synth_unit UNIT=vld_mcu`),
  both on the path from the bitstream view with its 706 ps budget.
  Inside hv_vld, the paths that end in `u_mcu`, which holds it, have
  +145.4 ps (`make synth`).
- Concealment inside an MBAFF frame steps per macroblock, not per pair.
  An error in a bottom macroblock leaves its top macroblock decoded.
- The slack of the bitstream loop from the offset register of hv_vld
  (`u_bits.offset`) into hv_bsf moved from +19.6 to +263.6 ps in the
  full build between two `make synth` runs in which neither end of the
  loop changed, so the linked margin depends on the netlist that Yosys
  makes of hv_vld. The port delays of the constraints have no override
  for `vld_bsf_search_valid`, so the unit runs of hv_bsf and hv_vld time
  that path with the 30 % budgets, and in the earlier run the window
  overrides did not match the linked design (104.2 ps against 260.5 ps
  at the window input of hv_vld, 1,791.1 ps against 1,753 ps beyond the
  window output of hv_bsf) and the path from hv_nbr reached
  `nbr_vld_syn_wr_ready` at 1,238.5 ps against the 706 ps budget of
  both unit runs. Only the linked figure covers these paths whole.
- hv_mvp's path from `cmd_mvp_poc` and `cmd_pic_cfg` into
  `cfg_field_poc` has given +146.8 to +336.0 ps in runs of nearly the
  same RTL (`synth_unit UNIT=mvp`, `make synth`), and the cause of the
  spread is not known. The current figures are +320.6 ps in
  `hv_mvp_full` and +255.3 ps in `hv_mvp_avc`.
- hv_vld takes up to 377 cycles for a B_8x8 macroblock of bi-predicted
  4x4 blocks with every block coded, above the stage budget of 300, and
  up to 304 for an intra 4x4 macroblock with every block coded
  (`unit_vld`, three seeds). A B_8x8 macroblock consumes bits in every
  cycle of its prediction syntax and residual, so overlapping cannot
  help. A second attempt took two mvd components, three levels, total_zeros
  with the first run_before and sub_mb_type pairs in one step and
  reached 300 cycles at most, but its unit run failed 425 MHz by
  1,344.7 ps over 68 levels (from the bitstream window into the level
  values of `u_res`), so it was not merged. The budget stays missed
  after two attempts. The testbench now draws its memory latencies from
  a random stream of their own, so the pictures of a seed no longer
  depend on the design's cycle timing.
- Single B pictures of the 352x288 target clip read up to 3.23 reference
  bytes per output pixel. The target holds for the B pictures of the
  clip together (2.88).
- hv_nbr reads both entries of the co-located frame macroblock pair for
  every macroblock of a frame or field picture of an interlaced stream,
  20 beats instead of 10, because the co-located picture's structure is
  known only from its entries.
- A reference-table entry whose DPB index is not below N_DPB is not
  rejected by descriptor validation. A prediction from it reads samples
  of 128 and the picture completes with FENCE_ERROR, as the
  specification states. The `ref_unassigned_*` cases (`--ref-edit`)
  compare such pictures with the model only, because the edit makes the
  later pictures differ from ffmpeg.
- A reference-table read error in the middle of an H.264 picture marks
  only that picture as not predictable. The later pictures that predict
  from its concealed slices are still compared with a model that decoded
  it without the error, so such a case on a P or B clip fails in the
  harness. The read-error cases on reference tables use intra clips.
- A picture stopped by an engine reset reports its full macroblock count
  in its completion record. The specification does not state the value.
- ffmpeg outputs no frame for an unpaired field, so the samples of a
  non-reference unpaired field are compared with the model only, and a
  reference one with ffmpeg only through the pictures that predict from
  it. The field writer drops each reference unpaired field in the next
  field pair, so no frame picture is decoded while one is marked. The
  co-located tie is covered in CAVLC B frame pictures only.
- For constrained intra prediction beside an MBAFF pair of the other
  structure whose macroblocks differ in kind, hv_ipred follows the
  standard's rule per sample. The reference model decides by the first
  row of each block and ffmpeg departs from the standard in two corner
  cases (described in the microarchitecture document). No libx264 clip
  reaches these cases, so only the random pictures of `unit_ipred`
  cover them.
- `gen_explicit_b_mono`, a monochrome stream with explicit B weights,
  matches the model, while its chroma differs from ffmpeg's output.
  ffmpeg also departs from the standard's strength 1 on an edge between
  a bi-predicted B_Skip macroblock and a P_Skip macroblock below it, so
  the CAVLC stream of mixed P and B slices is made with the loop filter
  off at slice edges (see `dv/model/README.md`).
- The units `hv_itq_idct`, `hv_itq_mq` and `hv_vld_jpeg` have no mutant
  rows.
- The last 8-core run of `make ci` took 20 min 57 s, above the aim of
  20 minutes, where an earlier run took 13 min 20 s. The cause was not
  looked into.
- The 2-core figure of `make ci` was measured before the 103 top-level
  cases added since, which add about 50 s of simulation CPU time, and on
  this machine. An earlier 2-core run on a slower machine took 88 min 9 s
  where the 8-core run took 21 min 15 s there.
  A mutant's rebuild gains little from the object cache: in m02 nearly
  every generated file of `tb_vld` compiled again, so only the Verilator
  runtime and the model were taken from the cache. Unit benches that go
  on after a failing case, such as `tb_dbf`, make a fault that passes
  its quick target expensive.
- `test_top` runs each case under a wall-clock time-out of 15 minutes
  (60 for cases tagged `long`), so a busy machine can fail it.
  `cabac_hd720_q16_rate` (336 s of CPU time) took 866 s at a load average
  of about 20, and it and `usage_t720_pics5` reached the time-out at a
  load of about 40.

## Testing

```
make ci
```

runs `lint` (Verilator `-Wall` and slang on both builds), `test` (the unit
testbenches `unit_<unit>` and `unit_jpeg_mcu`, the MBAFF runs
`unit_vld_mbaff`, `unit_cabac_mbaff` and `unit_mvp_mbaff`, the model tests
`model_mpeg2` and `test_jpeg_model`, and the top-level list `test_top`),
`elab` (Yosys reads each build and checks for latches, loops
and undriven or multiply driven nets) and `mutants`. It needs Verilator,
slang, Yosys, g++, ffmpeg with libx264, cjpeg and Python 3 with NumPy, and
`.ci/run` installs the Debian packages. `make perf` runs the three
full-length target clips outside CI and fails when one misses a target.
The top-level simulator is `obj_full/hv_sim` (and `obj_avc/hv_sim`):

```
make sim_full clips
obj_full/hv_sim --stream 0:build/clips/hd720_slice40.264 --check 0:build/clips/hd720_slice40.yuv --seed 1 --axi-lat 60:300
```

The unit tests of the MPEG and JPEG units check them
against independent references: `unit_idct` runs the IEEE 1180
procedure on the IDCT's output against a double-precision transform in
NumPy and compares it bit for bit with the model's integer transform,
`unit_mq` compares the inverse quantiser with the model and with MPEG-2
cases worked out from the standard, `unit_jpeg` decodes pictures
made at test time by ffmpeg's mjpeg encoder and by cjpeg (gray, every
sampling, optimised tables, restart intervals) and compares every block
with the model's JPEG entropy decoder, and `unit_vld_m2` parses MPEG-2
streams made at test time by ffmpeg's mpeg2video encoder and by the
model's stream writer, damaged ones included, and compares every record
and block with the MPEG-2 reference model.

### Continuous integration

`make ci` makes two calls of make. The first runs lint and builds the
stream writers beside it. The second starts the top-level simulators and
the clips first, then the unit builds and tests, the model tests, `elab`
and the mutants, which run at nice 10 behind the rest. `CI_JOBS` (the
number of cores unless given) sets the job slots of make, the parallel
compiles of the top-level builds, the clips encoded at once, the
top-level cases run at once and the mutants run at once. The unit
benches compile with two parallel jobs each.

Every Verilator build compiles through the object cache of
`scripts/mutants.sh cc`. An object is reused when its flags and its
preprocessed source match, and builds that need the same object at the
same time wait on its lock. The Verilator runtime therefore compiles
once for each set of flags, the model files once for both top-level
builds and for the unit benches, and a mutant recompiles only the files
that its fault changes. The unit benches share one set of optimisation
flags for this reason (OPT_FAST and OPT_GLOBAL at -O2, OPT_SLOW at -O1).
The top-level builds also set a gcse memory limit, so gcc skips that pass
on the few very large functions. The largest file of each build then
compiles in 37 s of CPU time instead of 112 s, and the quick cases pass
bit-exact and run no slower. Verilator groups the C++ files of a
top-level build into as many files as the build has compile jobs, so a
rebuild with another `HV_TB_JOBS` compiles the whole design again.

The model tools compile once as well. `hv_jpeg_model` links the model
objects of `hv_tb_unit`. `model_mpeg2` and `unit_mbaff_data` each run
`dv/model/build.sh`, into `build/model` and `build/unit_mbaff_data/model`
so that the two runs never write the same file, and under `make ci` both
compile through the object cache, so the second run takes the first
run's objects.

`test_top` starts the cases tagged `long` first and the others in
decreasing order of the decoded bytes of their clips, so no large case
starts late. Before the faults, the mutant run builds the benches and
streams of every test that an enabled row names (`unit_jpeg_mcu` for m41
to m44, the others their own unit's bench) and runs the quick target of
each of these tests on the design, side by side. Each fault then runs
its test's quick target and the whole test only when the quick target
passes, and the first failing run ends the fault. The units with the
longest tests start first.

#### CPU time

`make GOALS CPU_LOG=FILE` runs every recipe line through
`scripts/cpu_time.sh`, which appends the target, the user and system
time of the line and its children, and the wall time to FILE. A recipe
that calls make again is not counted, so the goals of `make ci` log
their own lines. `scripts/cpu_time.sh report FILE` sums the file by
target and by step.

The table gives the CPU time of each step, measured before the MPEG-2
merges. Every step except the mutants was run with `CPU_LOG` on a clean
build folder, in this order and with at most three jobs at once: `lint` with the stream
writers, `sim_full`, `sim_avc`, then `clips tb_unit unit elab
test_jpeg_model model_mpeg2 unit_jpeg_mcu` under `make -j2`, then
`test_top` with three cases at once. The object cache was on as under
`make ci`. The benches of hv_vld, hv_dbf, hv_mvp and the macroblock bench
of hv_cabac did not link in that run (fixed since), so their build time
is that of the failed build, which compiled every file, and their tests
were run after the fix. The machine's eight cores were shared with other
work at a load average of about 20, so the CPU times can be higher than
on an idle machine.

The mutants were not run in full. The quick target of every test was
run on the design with `scripts/mutants.sh design TEST`, and one row of
each test with `scripts/mutants.sh one ID` (m01, m02, m03, m05, m06,
m07, m08, m12, m33, m34, m35, m36 and m41), both under `/usr/bin/time`.
Every other row is counted at the time of the sampled row of its test.
After the quick target of `unit_dbf` changed, m05 and m13 were run again.
The rows of `unit_dbf` are counted at m13's 38 s, and m05 at 96 s, which
is its own 58 s with the objects of its first run in the cache and a
build as long as m13's. After the copies took the writers' objects, m50
and m15 were run for the rows of `unit_ipred` (23 s) and `unit_nbr`
(25 s).

| Step | CPU time before | CPU time after |
|---|---|---|
| `lint`, both builds | 31 s | 31 s |
| Top-level simulators `sim_full` and `sim_avc`, with the harness and the model | 366 s and 283 s | the same |
| Harness tools, stream writers and `hv_tb_unit` | 76 s | 79 s |
| `clips` | 138 s | 138 s |
| Unit bench builds, 22 Verilator runs | 936 s | 936 s |
| Unit streams and data (`unit_mbaff_data` in brackets) | 144 s (69 s) | 169 s (94 s) |
| Unit tests and MBAFF runs (`unit_mvp` in brackets) | 763 s (495 s) | 781 s (495 s) |
| Model tests, `model_mpeg2` and `test_jpeg_model` with their tools | 172 s | 82 s |
| `elab`, full and avc | 363 s and 357 s | the same |
| `test_top`, 303 cases (2,551 s in the simulators) | 2,681 s | 2,681 s |
| Mutants, the quick targets on the design | 211 s | 213 s |
| Mutants, 44 rows at the time of their test's sampled row | 4,633 s | 2,034 s |
| Total | 11,155 s (186 min) | 8,514 s (142 min) |

"Before" is this branch on the merged design before the changes of this
section were made. The changes since are these: the model tools compile
once, the four benches that did not link take the MPEG-2 model files,
`unit_jpeg_mcu` (18 s) joined `make unit`, `make mutants` builds the
bench of `unit_jpeg_mcu`, without which its quick target failed on the
design and stopped the mutant run, the quick target of `unit_dbf` also
runs `tb_dbf` on its own pictures without the streams (2 s on the
design), and a mutant's copy takes the objects of the stream writers
along with them. Without these objects make linked the writers again in
every copy, and for the rows of `unit_ipred` and `unit_nbr` it then
remade the MBAFF data, which took most of each row's 77 to 88 s.

#### Estimated time of `make ci`

`scripts/ci_estimate.py` estimates the wall time of `make ci` from these
CPU times. It places every job at its CPU time on the first free core, in
the order `make ci` starts them and after the jobs it needs: the lint
step first, each top-level build as Verilator alone and then its C++
files side by side with the largest alone, each top-level case after
both simulators and the clips, the unit tests after their benches, and
the quick targets on the design before the faults. It assumes that a job
keeps one core to itself and that nothing else runs on the machine.

```
python3 scripts/ci_estimate.py --cpu CPU_LOG... --cases build/tb/logs --mutants FILE --cores 8 2
```

With the CPU times after the changes it gives 19.4 minutes on 8 cores
and 72 minutes on 2 cores, inside the aims of 20 and 75 minutes by a
small margin. The time goes to `test_top` (45 minutes of CPU time), the
mutants (38 minutes), the unit bench builds (16 minutes), `elab` (12
minutes) and `unit_mvp` (8 minutes). The quick target of `unit_mvp` (166
s) runs on the design before any fault starts.

Before the changes it gives 27.5 minutes on 8 cores and 94 minutes on 2
cores, with every row of `unit_dbf` counted at m05's 553 s. Its fault in
`hv_dbf_out` passed the quick target of `unit_dbf` then (the edge and
boundary-strength benches, which do not contain that module), and
`tb_dbf` ran every stream to its cycle limit, because the bench goes on
after a failing picture. The unit bench's own pictures catch it in 42 s.

The figures were taken before a later merge of the design added the
MPEG-2 benches `unit_vld_m2` and `unit_mvp_m2` and the MPEG-2 streams of
`unit_itq` and `unit_ipred` (`unit_m2_clips`, 89 s of CPU time once), so
their time is not in them. After that merge an itq row (m11) took 45 s
and an ipred row (m51) 23 s, in line with the rows above.

The 51 JPEG cases of `test_top` were known failures when these CPU
times were taken and ended within seconds, so the time they take now
that JPEG pictures decode at the top is not in these figures.

These are estimates. The last timed runs of `make ci`, through `.ci/run`
on a clean clone, are in the Measured results table.

### Top-level tests

The cases of `test_top` are listed in `dv/tests/top_tests.txt` and the
clips they use in `dv/tests/cases`. `make clips` encodes the libx264
lists and writes the stream writer's lists into `build/clips`, which
takes about two minutes of CPU time. A case that fails for a reason
already known is listed with that reason in
`dv/tests/known_failures.txt` and does not fail the run.

libx264 and ffmpeg's mpeg2video encoder divide their work by thread
count, and by default take it from the number of cores, so the same
clip line would give another stream on another machine. Every libx264
line of the clip lists therefore sets `-threads` (unless it sets its own
for sliced threads), and the MPEG-2 scripts set `-threads 9`. The counts
are those the encoders choose on 8 cores, where the figures of this
README were measured: 12 for libx264, but at most one thread per two
macroblock rows of the encoded picture, and 9 for mpeg2video. The
noise pictures drawn with the `random` function of the geq filter
depend on its slice count in the same way, so those lines run geq as an
output filter with `-filter_threads 9`.

Each picture the block writes is compared with the reference model,
which decodes CAVLC and CABAC I, P and B frame, field and MBAFF
pictures, and output frames are also compared with ffmpeg where the case
names its clip with `@`. With `--max-pics` only the frames of the
decoded pictures are output, and each is compared with the ffmpeg frame
at its own place in the display order of the whole stream
(`inter_b176_bf3_pyramid_pics3`). In streams with P or B pictures the motion store
of each reference picture is compared with the model too, because direct
prediction reads it back. In interlaced streams the tiled buffers are
compared in their field-separated layout, each field on the rows of its
own parity, the second field of a frame also on the rows of the first,
and the two fields of a frame as one NV12 image. A reference-pixel read
(ARID 4) must lie inside one macroblock of a DPB buffer's planes, within
the current picture's size, and a co-located read (ARID 3) inside the
motion store of the buffer that D_COLOC names.

A reference-read checker holds the cache rule at the ports: every
reference sample that the model's vectors use must be covered by an
ARID 4 read made after the previous picture's last write response and
after the last write to that sample's buffer (a write response, or the
harness's copy at a reopen). It cannot see which cache line served a
sample. The `cache_reassign_permute_*` cases reopen P streams with their
DPB buffers permuted between pictures.

Engine reset and close-and-reopen run on intra, P/B and field streams
in CAVLC and CABAC. A picture aborted by an engine reset is not a
reference until it is decoded again: the harness closes its stream
during the reset and resubmits the aborted and later pictures in
decoding order after the reopen, with the model rolled back to the
state before them.

The cases for P, B and CABAC pictures fall into these groups. The CPU
times of the first two rows were measured on the current RTL, the others
when hv_cabac was first wired into `hv_top`.

| Group | Cases | CPU time |
|---|---|---|
| `usage_t720_pics5` (5 pictures of 1280x720) | 1 | 195 s |
| `target_b2160_pics1` (one 3840x2160 picture) | 1 | 346 s |
| CAVLC P and B cases (`inter_*`, `gen_*`, `corner_*`, `target_b352_scroll_pics5`) | 29 | 110 s |
| CABAC cases (`cabac_*`, `inter_two_streams`) | 38 | 156 s |
| avc build (`avc_inter_*`, `avc_cabac_*`) | 4 | 59 s |

`--perf-targets CYCLES:BYTES:BEATS` makes a run fail when a clip misses
the targets. The harness prints, for every picture and for every clip,
the cycles per macroblock, the reference bytes read (ARID 4) per output
luma pixel and the mean reference read burst in beats. Cycles and burst
are checked over every decoded picture of the clip, and reference bytes
over its B pictures, whose figure is printed beside the clip total. A
clip without B pictures or without reference reads fails the check.
`usage_t720` runs the clip and simulator command of the requirements'
usage section without its JPEG stream (`usage_t720_cam` adds it),
and `target_b2160` uses the 434-cycle target of 3840x2160 at 30 frames
per second. Cases tagged `long` start first and time out after an hour
instead of 15 minutes.

The inter corner cases cover vectors several hundred pixels beyond each
picture edge, explicit weights, offsets and denominators at the ends of
their ranges, long-term references, 1 to 16 references and damaged P and
B slices that are concealed by copy. A 4096-wide P and B stream is
followed by a 48-wide one at 200 to 300 cycles of AXI latency, and two
interleaved streams mix CAVLC and CABAC. The errors on ARID 3 and ARID 4
are injected into B and P clips. Slice data at byte addresses 0 and 1,
pictures of mixed P and B slices with temporal direct, and a field
stream with 17 DPB buffers whose pictures refer to buffers 0 and 16 have
cases of their own.

`hv_fieldgen --cabac-mbaff` writes CABAC MBAFF frames of its own, with a
given layout of frame and field pairs, I_PCM, Intra16x16 and coded
macroblocks, chosen mb_qp_delta values, P frames, and a frame picture or
another stream's picture before the MBAFF frame (the
`cabac_mbaff_gen_*` cases, listed in
`dv/tests/cases/cabac_mbaff_gen_streams.txt`). They cover the
mb_qp_delta context after a nonzero delta in either macroblock of a pair
and after a picture that ends on one, and an I_PCM macroblock of a frame
pair beside a field pair, upper or lower, in coded_block_pattern and
coded_block_flag. The `cabac_mbaff_gen_qp_slice_*` and
`cabac_mbaff_gen_slices_*` cases split each MBAFF frame into slices at
chosen or random pairs, where a nonzero mb_qp_delta on the last coded
macroblock before a slice start must not count for the first macroblock
of the next slice, in I and P frames of frame and field pairs. The
`field_b_over_i_*` cases decode a B field picture
with temporal direct over an I field of the same frame decoded before it,
bottom field first and top field first, in a DPB buffer that holds an
older P frame or was never written. The `field_b_over_mbaff_*` cases decode B field
pairs between MBAFF P frames of field, frame and intra pairs, in both
field orders and with temporal and spatial direct (B_Skip, B_Direct_16x16
and direct 8x8 blocks), with RefPicList1[0] of the other parity
(`opposite`, set by ref_pic_list_modification) or of the current field's
parity, and `cabac_field_b_over_mbaff_*` are their CABAC forms.
`field_b_over_frame_opposite_temporal` places such B fields over frame
pictures that are not MBAFF frames.

`--ref-edit PIC:LIST:INDEX:DPB` sets the DPB index of one reference-table
entry of a picture's P and B slices. The `ref_unassigned_*` cases name a
DPB index from N_DPB to 31, read by predictions (FENCE_ERROR, samples of
128) or present but never read (`*_unread`, which complete OK and are
also compared with ffmpeg). `hv_fieldgen --lone-field K:top|bottom`
writes a single field after frame K, as a reference of later P and B
fields or not, and `--colocated-tie` writes a B frame whose co-located
choice between the two fields of a frame is a tie of the order-count
distances (the `field_lone_*` and `*_tie_*` cases). IRQ_STATUS.ERROR is
required with every FENCE_ERROR completion and with no other.

A refused H.264 picture (`--desc-edit`, which must make the picture
DESC_ERROR or UNSUPPORTED) or one dropped by a read error before its
start leaves its target buffer, pixels and motion store, as memory
holds it, and the model takes both from memory for the later pictures
(`desc_refused_*`, `err_read_arid0_drop_*`). A picture whose co-located
read would reach motion-store rows that no reference picture wrote
fails the run, because the specification gives such rows no meaning.

### JPEG tests

`make clips` also makes the JPEG clips of `dv/tests/cases/jpeg_clips.txt`
with `dv/tests/make_jpeg.sh`: MJPEG files from ffmpeg's mjpeg encoder,
single pictures from cjpeg (gray, every sampling, restart intervals in
MCUs and in rows, optimised and default Huffman tables, one to four
quantisation tables, 48x48 to 4096x2304), and damaged copies of them
written by `dv/tests/jpeg_corrupt.py` with a fixed seed (a dropped RST
marker, a wrong RST number, EOI before the last MCU, truncated data,
a run of one bits that no Huffman code matches and flipped bits, one of
which gives a coefficient index past 63). The same script inserts a
marker (`FF01`, `FF02`, `FF80`, `FFC4`, `FFE0` or `FFFE`) at a byte
boundary inside one interval of gray and 4:2:0 pictures with and
without restart intervals, away from stuffed bytes and other markers,
renumbers the RSTn at the end of one interval so that it names an
interval after the last, and inserts bytes or a marker between the last
MCU of a complete interval and the RSTn or EOI after it. A marker inside
the scan data ends the data of the MCU being decoded, so the first MCU
that needs a bit at or beyond it fails and the marker search starts at
that marker. Bytes or a marker after a complete interval are no error,
and those pictures complete OK with every MCU intact.
The 12 gray and 4:2:0 pictures `fill_*` and `bad_ffrun_*`, with and
without restart intervals, carry one to six fill bytes (`FF`) in front
of every RSTn and of EOI, which must leave every MCU and ffmpeg's output
as in the clean picture, or `FF FF 00` or `FF FF FF 00` inserted as the
markers are, which end the data at their first `FF`, and their 12 model
cases and 23 top-level cases (`jpeg_fill_*`, `jpeg_bad_ffrun_*` and their
`avc_` forms) pass.
The 12 pictures `bad_short_*` (gray, 4:2:0 and 4:2:2 with restart
intervals in MCUs and in rows, and without restart intervals) lose one or
more bytes at the end of one interval in front of its RSTn or EOI, or are
cut inside the picture and closed with EOI, so that an MCU reaches the
marker early, and their 12 model cases and 24 top-level cases
(`jpeg_bad_short_*` and their `avc_` forms) pass.
`dv/tests/jpeg_write.py` writes a gray and a 4:2:0 picture with the
default Huffman tables whose scan data starts with a `00` byte. ffmpeg
decodes every clean clip to raw planes at its own sampling, and djpeg
decodes the cjpeg pictures.

`make test_jpeg_model`, part of `make test`, runs `hv_jpeg_model` on each
clip. It decodes the picture through its descriptor as the block does
and fails when a plane is below 45 dB PSNR against ffmpeg on any picture
or below 45 dB against djpeg, when a clean picture reports an error,
when an MCU count differs from the one the list gives, or when a damaged
picture conceals another number of MCUs
than its damage and the resynchronisation rule allow or changes an MCU
outside the damaged restart intervals. The readings of the error rules
that the model takes are listed in `dv/model/README.md`.

| Model check, `make test_jpeg_model` | Result |
| --- | --- |
| Cases | 82 pass, 2 known failures (ffmpeg's 4:2:2 and 4:4:4 sampling factors) |
| Lowest plane PSNR against ffmpeg, every picture of the clean clips | 58.56 dB (`cj_444_restart_rows`) |
| Lowest PSNR against djpeg | 61.41 dB |
| MCUs of 1920x1080 4:2:2, 600x200 gray and 4096x2304 4:4:4 | 16,200, 1,875 and 147,456 |

At the top, a stream file that starts with SOI is a JPEG stream of one
or more pictures. The harness opens it with S_CFG.STD JPEG, OUT_FMT
raster and N_DPB 0,
builds one descriptor per picture with its tables and one slice entry,
and compares every record at the unit boundaries, every output byte and
the completion counts with the model. With `--check` each picture is
also held to 45 dB against ffmpeg. Each picture prints its cycles per
MCU. `--split-marker` places the first picture's data so that its first
marker (an RST marker, or EOI where there is none) starts in the last
byte of a 16-byte unit, which splits it across an AXI beat in both
builds. A marker behind fill bytes starts at the first of them, so in
`jpeg_fill_split_rst`, `jpeg_fill_split_eoi` and their `avc_` forms the
beat boundary falls inside the fill run. `--data-at 0` and `--data-at 1`
place a picture's scan data at byte address 0 or 1, with the header
bytes below it placed as they lie in the file (`jpeg_zero_*_at0`,
`jpeg_zero_*_at1` and their `avc_` forms). `--cut-after-ff` ends the
first picture's data right after a stuffed FF byte inside an MCU, so the
lone FF that the end address cuts is decoded as data
(`jpeg_cut_ff_*`), and `--desc-edit` reaches JPEG descriptors for the
validation cases `jpeg_desc_*`. The JPEG cases are named
`jpeg_*` and `avc_jpeg_*`, with `usage_t720_cam` running the usage
command of the requirements with `cam.mjpg` (`make perf`) and
`usage_t720_cam_pics3` its first three pictures of each stream.

### MPEG-2 tests

`make clips` also makes the MPEG-2 clips of
`dv/tests/cases/mpeg2_top_clips.txt` with `dv/tests/make_mpeg2.sh`. Short
mpeg2video clips from ffmpeg cover intra-only, IP and IBBP GOPs, a
15-frame GOP, interlaced frame pictures with field DCT and field motion
in either field order, alternate scan, intra_vlc_format 1, q_scale_type
1, loaded matrices and intra_dc_precision 9 and 10, from 48x48 to
1920x1088 and 4096x48. ffmpeg writes frame pictures only, so field
pictures come from `hv_mpeg2_gen`: field pairs of either order with I/P
and P/P pairs, dual prime in field and frame pictures, 16x8 prediction,
skipped macroblocks, slices that start inside a row, large f_codes and
frame and field pictures mixed. `dv/model/mpeg2_edit.py` writes damaged
copies (dropped, repeated and backward slices, slice rows beyond the
picture, a quantiser of 0, invalid and escaped addresses, f_code 15 and
truncated slices). ffmpeg decodes every clean clip to yuv420p frames in
display order.

At the top, a stream file that starts with a sequence header is an
MPEG-2 stream. The harness parses it with the model's `mpeg2::Driver`,
opens the stream with S_CFG.STD MPEG-2 (INTERLACED when the sequence is
not progressive) and the DPB buffers that the driver assigns, and builds
each picture's descriptor, D_QUANT table and single slice entry with the
model's descriptor functions. The model decodes every descriptor as the
block reads it from the ring. At the unit boundaries each record is
compared with the model: levels, residuals and pixels, kind,
quantiser_scale_code, coded blocks, dct_type, slice number and the first
and last flags, and at the vld->itq link the motion syntax that the
macroblock codes (motion type, directions, field selects, vector
differences and dmvector). The output is compared byte for byte with
the model in the tiled buffers (field-separated in interlaced streams,
a field picture on the rows of its parity) and in NV12, and so are the
completion status and counts. With `--check` each output frame in
display order is also held to 45 dB per plane against ffmpeg, because
the IDCT is not normative. Each picture prints its cycles per
macroblock. The reference-read checker holds MPEG-2 pictures to its rule
with the samples of each half-sample prediction (one more column or row
at a half position, chroma vectors halved toward zero) in the frames and
fields that the descriptor names, the first field of a second P field in
the picture's own target buffer. Engine reset, hardware reset and close
with reopen run on MPEG-2 streams as on H.264 ones, with the MPEG-2
model rolled back to its state before each resubmitted picture. A picture
that an injected error on its descriptor, table or slice-list read ends
with AXI_ERROR rolls the model back to its state before that picture,
with the picture's rows of its target buffer taken from memory as the
block left them, and every later picture of the stream is modelled again
from its ring entry and compared with the model (not with ffmpeg).
`--desc-edit` changes descriptor words after the model's driver wrote
them, and the reference-read checker follows
the edited D_REFS. A picture refused with DESC_ERROR or UNSUPPORTED
leaves its target buffer as memory holds it, and the model takes those
rows for the later pictures that predict from it
(`mpeg2_desc_refused_*`). `--no-interlaced-cfg SID` opens an MPEG-2
stream of interlaced frame pictures without S_CFG.INTERLACED, so its
buffers are stored in frame order and its field and dual-prime
predictions read fields of frame-ordered macroblocks (`mpeg2_nointl_*`,
from ffmpeg's clips with field motion and from `hv_mpeg2_gen` with
`--edge-pct`, which takes field vectors to the first and last rows of
their field, and `--directed`), also under engine reset, close and
reopen, buffer permutation and read errors, and beside a stream opened
with the flag. What
the specification leaves open is not compared: the quantiser, slice
number and first flag of concealed records, the motion type of intra
macroblocks, the motion syntax of skipped ones, dct_type where the
standard leaves it unused, and field selects and vectors that a
macroblock does not code. `tb_unit` checks the coded
syntax that the monitors expect for each motion type, the checker's
verdicts on MPEG-2 records and the reference-read rule of MPEG-2
predictions.

The cases are named `mpeg2_*`, and every one of them runs in `make ci`
except `mpeg2_p1920_1088` and `mpeg2_i1920_1088_nv12`, which run under
`make perf` (80.1 and 248.7 cycles per macroblock, 110 s and 304 s of
CPU time). The `avc_mpeg2_*` cases require the avc build to complete
every MPEG-2 descriptor with UNSUPPORTED without a write, also beside an
H.264 stream.

`make unit_cabac_clips` and `make unit_cabac_pb_clips` run hv_cabac on
libx264 CABAC intra and P/B clips against the model,
`dv/model/run_field_clips.sh` checks the model's MBAFF and field-picture
decoding against ffmpeg, and `make perf_mcf` measures the cache. None of
them is in `make ci`. Synthesis and timing (`make synth`, `make synth_unit
UNIT=<unit>`), the layouts and the gate-level checks (`make pnr`,
`make gl_reset`, `make gl_test`) are described in `syn/README.md`.
