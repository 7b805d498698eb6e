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
     (parse stage)                  \            |             /
                                     `------- hv_nbr (upper-row context in memory)

  built and unit-tested, not yet placed in hv_top:
  hv_cabac (parse stage)   hv_mvp -> hv_mcf (reference cache) -> hv_interp -> hv_ipred
```

The specification is in `doc/`: `interface.rst` (ports, registers,
memory formats, errors), `microarch.rst` (records and handshakes between
units, memories) and `design_review.rst` (the review findings and the
tests that cover them). The register map is also in `include/hv_regs.h`,
which the testbench's driver includes.

## Builds

| Build | AXI data | Standards decoded at the top level | File list |
|---|---|---|---|
| full | 128 bits | H.264 CAVLC intra | `rtl/hv_full.f` |
| avc | 64 bits | H.264 CAVLC intra | `rtl/hv_avc.f` |

## Features that work now

- H.264 High profile CAVLC I pictures, 4:2:0 and monochrome, frame
  pictures from 48 to 4096 pixels wide and high: every intra macroblock
  type including I_PCM, the 8x8 transform, scaling matrices, constrained
  intra prediction, QP 0 to 51 with both chroma offsets, any slice layout
  and the loop filter with all its controls. Output is bit-exact to ffmpeg
  on every clip of the test list.
- Tiled output into DPB buffers and NV12 raster output with cropping.
- 16 streams with descriptor rings, doorbells, round-robin scheduling,
  descriptor and table prefetch, completion FIFOs, the interrupt, close
  and reopen, and the engine reset.
- Descriptor validation, the write fence, AXI error handling and
  concealment of damaged, truncated and backward slices with the concealed
  count reported.
- hv_bsf finds MPEG-2 slice start codes, MPEG-4 start codes and resync
  markers and JPEG markers (unit level, no parser uses the search yet).
- hv_nbr serves the motion class, writes the motion store and prefetches
  co-located motion (unit level, tied off at the top).

Units built and tested on their own, but not yet wired into `hv_top`:

- hv_cabac: the arithmetic decoder at one bin per cycle, the 460 contexts
  in flops with their initialisation, and the syntax machine for I
  slices, compared bin by bin and block by block with the reference
  model on libx264 CABAC clips.
- hv_mvp: H.264 vector prediction for every partition shape, P_Skip,
  spatial and temporal direct, explicit and implicit weights, fetch and
  prediction commands, for frame pictures.
- hv_mcf: the 16 KB 4-way reference cache with per-row valid bits,
  merged fills, 32 outstanding fills, pinning and clamping.
- hv_interp: quarter-sample luma, eighth-sample chroma and weighted
  prediction.
- The inter path of hv_ipred (built in, disabled at the top by its
  `INTER_EN` parameter).

The reference model (`dv/model`) decodes CAVLC and CABAC I, P and B
frame pictures bit-exact to ffmpeg on every clip of its lists, including
the usage clip of the requirements.

## Measured results

| Quantity | Result | Target | Make target |
|---|---|---|---|
| Stream switch, last write response to next slice-data read | 75 to 78 cycles | at most 2,000 | `test_top` |
| Cycles per macroblock, 1280x720 intra, AXI latency 1 to 20 | 83.2 | (B-picture target not measurable yet) | `test_top` |
| Cycles per macroblock, 4096x48 and 48x4096 intra | 79.1 to 95.6 | | `test_top` |
| Mean read burst, 1280x720 intra | 8.9 beats | at least 4 | `test_top` |
| hv_itq, every block coded (I4x4, I8x8, I16x16) | 77, 108, 85 cycles | at most 300 | `unit_itq` |
| hv_ipred, worst intra 4x4 / bi-predicted 16x16 macroblock | 91 / 31 cycles | at most 300 | `unit_ipred` |
| hv_dbf, steady state | 78 cycles | at most 300 | `unit_dbf` |
| hv_vld, intra 4x4 with all 384 coefficients | 267 to 269 cycles, 283 at most | at most 300 | `unit_vld` |
| hv_vld, intra 4x4 with every block coded | 194 to 203 cycles, 296 at most | at most 300 | `unit_vld` |
| hv_vld, B_8x8 of bi-predicted 4x4 blocks, every block coded | 278 to 289 cycles, 368 at most | at most 300 | `unit_vld` |
| hv_cabac, bins per cycle inside coefficient blocks | 1.000 | 1 | `unit_cabac` |
| hv_cabac, slice start (context initialisation) | 60 cycles | about 64 | `unit_cabac` |
| hv_mvp, bi-predicted 16x16 / 4 x 8x8 / 16 x 4x4 / B_Skip temporal | 9 / 30 / 114 / 178 cycles | at most 300 | `unit_mvp_perf` |
| hv_interp, bi-predicted 16x16 / 4 x 8x8 / 16 x 4x4 | 60 / 144 / 384 cycles | at most 300 for 16x16 | `unit_interp` |
| hv_mcf, bytes per output luma sample on synthetic 720p streams | 1.85 to 4.91 | at most 3.0 on B clips | `perf_mcf` |
| hv_mcf, mean read burst on the same streams | 5.1 to 7.5 beats | at least 4 | `perf_mcf` |
| Top-level cases | 81 pass, 77 known failures (P, B and CABAC not wired) | | `test_top` |
| Mutants (deliberate test bugs), units in the run | 30 of 30 run killed, 2 proved equivalent, 2 waived, 4 not yet run | every one killed or proved | `mutants` |

Timing before placement at the slow corner, 2,353 ps period with 200 ps
setup uncertainty, is in `syn/README.md` with its make targets. Every
unit meets it except hv_vld, and the full build met it (+154.8 ps) on the
RTL before the latest window and bsf changes.

## Known issues

- Not built at the top level: CABAC, inter prediction (hv_mvp, hv_mcf
  and hv_interp are not placed in `hv_top`, hv_cmd does not load
  reference tables into slots, the descriptor has no co-located DPB
  field), B pictures, direct and weighted prediction, field and MBAFF
  pictures, MPEG-2, MPEG-4 and JPEG. Their descriptors complete with
  UNSUPPORTED, and P or B slices are concealed with UNSUPPORTED. The avc
  build therefore lacks JPEG as well.
- Not built in the units: CABAC P and B syntax elements and MBAFF in
  hv_cabac, field and MBAFF prediction in hv_mvp, MPEG half-sample paths
  in hv_interp, the MPEG-4 data-partitioning cursors in hv_bsf.
- Copy concealment from the descriptor's concealment reference is built
  in hv_ipred but not reachable, so concealed macroblocks are DC
  predicted and the test `unsupported_p_slices` fails.
- `err_read_arid3` and `err_read_arid4` cannot inject an error, because
  nothing at the top reads co-located motion or reference pixels yet.
- The targets for B-picture clips (400 cycles per macroblock, 3.0
  reference bytes per output pixel, mean burst of 4 beats) cannot be
  measured until inter prediction runs at the top. On synthetic streams
  hv_mcf reads 4.0 to 4.9 bytes per output luma sample where blocks
  change vector and reference at random, within 3% of the bound for no
  reuse between macroblock rows.
- hv_vld misses 425 MHz at unit level by 525 ps on the bitstream window
  loop (`bsf_vld_view` to `vld_bsf_consume_bits`, `synth_unit UNIT=vld`,
  with the port budgets of both sides in one path). Two restructuring
  attempts brought it to 421 ps, and the P and B syntax added 103 ps.
  Unit netlists joined under the top wiring gave 506 ps on the same loop
  (timed by hand, no make target), while the flat full build met it on
  earlier RTL.
- hv_vld takes up to 368 cycles for a B_8x8 macroblock of bi-predicted
  4x4 blocks with every block coded, above the stage budget of 300.
- Two files are past the split point of about 600 lines:
  hv_cabac_mb.sv (757) and hv_vld_mb.sv (649).
- hv_vld parses CAVLC P and B slices at unit level only. The top keeps
  `cfg_vld_inter_enable` low, so P and B slice entries are still
  concealed.
- hv_interp reaches 4.9 luma samples per cycle on 8x8 partitions with
  both phases fractional, below the eight asked for, because one 24-sample
  reference row arrives per cycle.
- hv_mcf does not check `dpb_valid`, so a command naming an unassigned
  buffer would read near address 0 (the parse stage rejects such a
  reference index first).
- `make synth` has run the full build only, on earlier RTL. The avc build
  has not been synthesised.
- A slice whose data starts at address 0 or 1 is untested: hv_bsf fetches
  from two bytes before the data address to learn the emulation-prevention
  state, and below address 0 that lead-in is not defined.
- The mutants of hv_interp and hv_cabac are drawn (m33, m36, m37, m40)
  but not yet run by `make mutants`. m33 and m36 are killed. m37 and m40
  push a write one past the end of an array, which simulation ignores,
  and their eqy proofs did not finish in time (`dv/mutants/README.md`).
- `make ci` (through `.ci/run` on a clean clone) took 9 min 52 s on 8
  cores. Its 65 minutes of CPU time mean about 35 minutes on 2 cores,
  which is estimated from the CPU time and not measured.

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

`make unit_cabac_clips` runs hv_cabac on libx264 CABAC intra clips
against the model, and `make perf_mcf` measures the cache. Neither is in
`make ci`. Synthesis and timing (`make synth`, `make synth_unit
UNIT=<unit>`) are described in `syn/README.md`.
