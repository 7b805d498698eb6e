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
| full | 128 bits | H.264 CAVLC and CABAC I, P and B frame pictures | `rtl/hv_full.f` |
| avc | 64 bits | H.264 CAVLC and CABAC I, P and B frame pictures | `rtl/hv_avc.f` |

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
  pictures and the co-located read of B pictures.
- Output is bit-exact to the reference model, and to ffmpeg where the
  case names its clip, on every case of the top-level list, including
  the t720 command of the requirements' usage section (without its JPEG
  stream).
- Tiled output into DPB buffers and NV12 raster output with cropping.
- 16 streams with descriptor rings, doorbells, round-robin scheduling,
  descriptor and table prefetch, reference tables loaded per slice,
  completion FIFOs, the interrupt, close and reopen, and the engine
  reset.
- Descriptor validation, the write fence, AXI error handling on every
  read client (ARID 0 to 4) and the write path, and concealment of
  damaged, truncated and backward slices with the concealed count
  reported. Concealed macroblocks are copied from the descriptor's
  concealment reference when it names one, and DC predicted otherwise.
- hv_bsf finds MPEG-2 slice start codes, MPEG-4 start codes and resync
  markers and JPEG markers (unit level, no parser uses the search yet).
- hv_dbf writes field pictures into the field-separated tiled layout and
  into every other NV12 row (unit level, field decoding is not built).

The reference model (`dv/model`) decodes CAVLC and CABAC I, P and B
pictures bit-exact to ffmpeg on every clip of its lists, frame, field
and MBAFF pictures included (`dv/model/run_field_clips.sh` for the
interlaced lists).

## Measured results

The top-level figures come from `make test_top`, with the case named.

| Quantity | Result | Target |
|---|---|---|
| Cycles per macroblock, usage clip t720 (1280x720 CABAC B, AXI latency 60 to 300, `usage_t720`) | 160.7 | at most 400 |
| Cycles per macroblock, 3840x2160 CABAC B clip, 3 pictures (`target_b2160`) | 159.2 | at most 434 |
| Cycles per macroblock, 352x288 CAVLC B clip (`target_b352_scroll`) | 134.1 | at most 400 |
| Reference bytes per output pixel, same three clips | 2.05, 1.36, 2.35 (B pictures alone 2.80, 2.58, 2.88) | at most 3.0 |
| Mean reference read burst, same three clips | 7.76, 9.79, 6.72 beats | at least 4 |
| Stream switch, last write response to next slice-data read | 75 to 79 cycles on intra streams, 1,384 at most with P/B table loads (`usage_t720`) | at most 2,000 |
| Cycles per macroblock, CAVLC B clips of libx264 (`inter_b*`) | 98.2 to 120.4 | |
| Cycles per macroblock, 1280x720 CAVLC intra (`clip_hd720_slice40`) | 102.1 | |
| Cycles per macroblock, 1280x720 CABAC intra at 150 bytes per macroblock (`cabac_hd720_q16_rate`) | 1,672.8 | |
| hv_itq, every block coded (I4x4, I8x8, I16x16), `unit_itq` | 77, 108, 85 cycles | at most 300 |
| hv_ipred, worst intra 4x4 / bi-predicted 16x16 macroblock, `unit_ipred` | 91 / 31 cycles | at most 300 |
| hv_dbf, tiled / NV12 / field picture, `unit_dbf` | 80.8 / 87.8 / 87.6 cycles | at most 300 |
| hv_vld, intra 4x4 with all 384 coefficients, `unit_vld` | 267 to 269 cycles, 283 at most | at most 300 |
| hv_vld, intra 4x4 with every block coded, `unit_vld` | 194 to 203 cycles, 296 at most | at most 300 |
| hv_vld, B_8x8 of bi-predicted 4x4 blocks, every block coded, `unit_vld` | 273 to 306 cycles, 375 at most | at most 300 |
| hv_cabac, bins per cycle inside coefficient blocks, `unit_cabac` | 1.000 | 1 |
| hv_cabac, slice start (context initialisation), `unit_cabac` | 60 cycles | about 64 |
| hv_mvp, bi-predicted 16x16 / 4 x 8x8 / 16 x 4x4 / B_Skip temporal, `unit_mvp_perf` | 9 / 30 / 114 / 178 cycles | at most 300 |
| hv_interp, bi-predicted 16x16 / 4 x 8x8 / 16 x 4x4, `unit_interp` | 60 / 80 / 224 cycles | at most 300 |
| hv_interp, predicted luma samples per cycle on 8x8 partitions, `unit_interp` | 9.1 | at least 8 |
| hv_mcf, rows per cycle on 13x13 rectangles (two 13-sample rows per transfer), `unit_mcf` | 1.86 | at least 8 samples per cycle |
| hv_mcf, bi-predicted 16 x 4x4 with every line a hit, `unit_mcf` | 224 cycles | at most 300 |
| Top-level cases, `test_top` | 159 pass, no known failures | |
| Mutants (deliberate test bugs), all twelve units in the run, `mutants` | 32 of 32 run killed, 4 proved equivalent, 2 waived (38 rows) | every one killed or proved |

Timing before placement at the slow corner, 2,353 ps period with 200 ps
setup uncertainty, is in `syn/README.md` with its make targets. Every
unit meets it at unit level except hv_vld (-775.5 ps).

## Known issues

- Not built at the top level: field and MBAFF pictures, MPEG-2, MPEG-4,
  JPEG, TRANSFORM_BYPASS and 4:2:2 or 4:4:4. Their descriptors complete
  with UNSUPPORTED. The avc build therefore lacks JPEG as well.
- Interlaced decoding exists in the reference model and in the output
  writer of hv_dbf only. Not built: mb_field_decoding_flag in hv_vld and
  hv_cabac, the MBAFF neighbour rules of every unit, field references in
  hv_mvp and hv_mcf, the field placement of the motion store, and the
  acceptance of field structures in hv_cmd. The model shows that the
  saturated absolute mvd of the CABAC neighbour fields must hold values
  up to 66 for MBAFF, where it now stops at 63.
- Not built in the units: MPEG half-sample interpolation in hv_interp
  and the MPEG-4 data-partitioning cursors in hv_bsf.
- A picture whose D_COLOC is valid must contain B slices only, because
  hv_mvp takes co-located records for B macroblocks alone.
- hv_vld misses 425 MHz at unit level by 775.5 ps (`synth_unit
  UNIT=vld`, figures in `syn/README.md`). Two restructuring attempts on
  the bitstream window loop left it failing by 547.7 ps under the two
  port budgets of a unit run, the entry store of `u_out` fails through
  one unbuffered net that drives 28 macros, and internal paths of
  `u_res`, `u_mb` and `u_coef` fail by up to 219.1 ps. The whole design has no timing figure on the current RTL,
  because `make synth` needs more than three hours per build on this
  machine, and the avc build has never completed.
- hv_vld takes up to 375 cycles for a B_8x8 macroblock of bi-predicted
  4x4 blocks with every block coded, above the stage budget of 300. No
  attempt has been made to shorten it.
- Single B pictures of the 352x288 target clip read up to 3.23 reference
  bytes per output pixel. The target holds for the clip average (2.35).
- Engine reset and close-and-reopen are tested on intra streams only.
  The harness resubmits an aborted picture after later ones, so in P and
  B streams it expects references that the block never wrote. Two probes
  showed such differences (stream b176_bf3 with `--eng-reset-at 30000`,
  seed 301, and b176_temporal with `--close-at 20000:0`, seed 304).
- `gen_explicit_b_mono`, a monochrome stream with explicit B weights,
  matches the model, while its chroma differs from ffmpeg's output.
- hv_mcf does not check `dpb_valid`, so a command naming an unassigned
  buffer would read near address 0 (the parse stage rejects such a
  reference index first).
- hv_cmd's cache invalidate strobe is not connected. hv_mcf empties
  itself at every picture start, which is the same boundary.
- A slice whose data starts at address 0 or 1 is untested: hv_bsf fetches
  from two bytes before the data address to learn the emulation-prevention
  state, and below address 0 that lead-in is not defined.
- `make ci` (through `.ci/run` on a clean clone) took 16 min 3 s on 8
  cores and 96 minutes of CPU time, so about 50 minutes on 2 cores
  (estimated from the CPU time, not measured), above the ten minutes
  that CI aims at. The two largest top-level cases (`target_b2160` and
  `usage_t720`) take about 13 minutes of it on one core.

## Testing

```
make ci
```

runs `lint` (Verilator `-Wall` and slang on both builds), `test` (the unit
testbenches `unit_<unit>` and the top-level list `test_top`), `elab`
(Yosys reads each build and checks for latches, loops and undriven or
multiply driven nets) and `mutants`. It needs Verilator, slang, Yosys,
g++ and ffmpeg with libx264, and `.ci/run` installs the Debian packages.
The top-level simulator is `obj_full/hv_sim` (and `obj_avc/hv_sim`):

```
make sim_full clips
obj_full/hv_sim --stream 0:build/clips/hd720_slice40.264 --check 0:build/clips/hd720_slice40.yuv --seed 1 --axi-lat 60:300
```

### Top-level tests

The cases of `test_top` are listed in `dv/tests/top_tests.txt` and the
clips they use in `dv/tests/cases`. `make clips` encodes the libx264
lists and writes the stream writer's lists into `build/clips`, which
takes about two minutes of CPU time. A case that fails for a reason
already known is listed with that reason in
`dv/tests/known_failures.txt` and does not fail the run.

Each picture the block writes is compared with the reference model,
which decodes CAVLC and CABAC I, P and B frame pictures, and output
frames are also compared with ffmpeg where the case names its clip with
`@`. In streams with P or B pictures the motion store of each reference
picture is compared with the model too, because direct prediction reads
it back. A reference-pixel read (ARID 4) must lie inside one macroblock
of a DPB buffer's planes, within the current picture's size, and a
co-located read (ARID 3) inside the motion store of the buffer that
D_COLOC names.

The cases for P, B and CABAC pictures fall into these groups. Their
CPU times were measured with the inter path and hv_cabac wired into
`hv_top`.

| Group | Cases | Macroblocks | CPU time |
|---|---|---|---|
| `usage_t720` (12 pictures of 1280x720) | 1 | 43,200 | 263 s |
| `target_b2160` (3 pictures of 3840x2160) | 1 | 97,200 | 513 s |
| CAVLC P and B cases (`inter_*`, `gen_*`, `corner_*`, `target_b352_scroll`) | 29 | 21,038 | 110 s |
| CABAC cases (`cabac_*`, `inter_two_streams`) | 38 | 13,438 | 156 s |
| avc build (`avc_inter_*`, `avc_cabac_*`) | 4 | 2,370 | 59 s |

`--perf-targets CYCLES:BYTES:BEATS` makes a run fail when a clip misses
the B-picture targets. The harness prints, for every picture and for
every clip, the cycles per macroblock, the reference bytes read (ARID 4)
per output luma pixel and the mean reference read burst in beats. The
clip figures are totals over every decoded picture of the clip, I and P
pictures included, and a clip without reference reads fails the check.
The reference bytes per pixel of the B pictures alone are printed beside
them but not checked.
`usage_t720` runs the clip and simulator command of the requirements'
usage section without its JPEG stream, which this build does not decode,
and `target_b2160` uses the 434-cycle target of 3840x2160 at 30 frames
per second. Cases tagged `long` start first and time out after an hour instead of
15 minutes.

The inter corner cases cover vectors several hundred pixels beyond each
picture edge, explicit weights, offsets and denominators at the ends of
their ranges, long-term references, 1 to 16 references and damaged P and
B slices that are concealed by copy. A 4096-wide P and B stream is
followed by a 48-wide one at 200 to 300 cycles of AXI latency, and two
interleaved streams mix CAVLC and CABAC. The errors on ARID 3 and ARID 4
are injected into B and P clips.

`make unit_cabac_clips` and `make unit_cabac_pb_clips` run hv_cabac on
libx264 CABAC intra and P/B clips against the model,
`dv/model/run_field_clips.sh` checks the model's MBAFF and field-picture
decoding against ffmpeg, and `make perf_mcf` measures the cache. None of
them is in `make ci`. Synthesis and timing (`make synth`, `make synth_unit
UNIT=<unit>`) are described in `syn/README.md`.
