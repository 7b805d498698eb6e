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
```

The specification is in `doc/`: `interface.rst` (ports, registers,
memory formats, errors), `microarch.rst` (records and handshakes between
units) and `design_review.rst` (the review findings and the tests that
cover them). The register map is also in `include/hv_regs.h`, which the
testbench's driver includes.

## Builds

| Build | AXI data | Standards decoded today | File list |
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

## Measured results

| Quantity | Result | Target | Make target |
|---|---|---|---|
| Stream switch, last write response to next slice-data read | 73 to 79 cycles | at most 2,000 | `test_top` |
| Cycles per macroblock, 1280x720 intra, AXI latency 1 to 20 | 88.6 to 99.0 | (B-picture target not measurable yet) | `test_top` |
| Cycles per macroblock, 4096x48 and 48x4096 intra | 79.8 to 97.1 | | `test_top` |
| Mean read burst, 1280x720 intra | 8.2 to 8.9 beats | at least 4 | `test_top` |
| hv_itq, every block coded (I4x4, I8x8, I16x16) | 77, 108, 85 cycles | at most 300 | `unit_itq` |
| hv_ipred, worst-case intra 4x4 macroblock | 91 cycles | at most 300 | `unit_ipred` |
| hv_dbf, steady state | 78 cycles | at most 300 | `unit_dbf` |
| hv_vld, intra 4x4 with all 384 coefficients | 370 cycles | at most 300 | `unit_vld` |
| Top-level cases | 80 pass, 4 known failures | | `test_top` |
| Mutants (deliberate test bugs) | 27 of 30 killed, 1 proved equivalent, 2 waived | every one killed or proved | `mutants` |
| Whole CI run on 8 cores | 13 minutes | ten minutes | `ci` |

## Known issues

- Not built yet: CABAC (hv_cabac), inter prediction (hv_mvp, hv_mcf,
  hv_interp) with B pictures, direct and weighted prediction, field and
  MBAFF pictures, MPEG-2, MPEG-4 and JPEG. Their descriptors complete with
  UNSUPPORTED, and P or B slices are concealed with UNSUPPORTED. The avc
  build therefore lacks JPEG as well.
- hv_bsf has no start-code or marker search and no MPEG-4 cursors yet,
  which MPEG-2, MPEG-4 and JPEG need.
- Copy concealment from the descriptor's concealment reference is not
  built. Concealed macroblocks are always DC predicted, so the test
  `unsupported_p_slices` fails.
- `damaged_corrupt_c` hangs: a picture of one-macroblock slices with
  corrupted data never completes (30 of 36 records reach the loop filter).
- hv_vld takes 370 cycles for an intra 4x4 macroblock with every
  coefficient non-zero, above the stage budget of 300.
- `err_read_arid3` and `err_read_arid4` cannot inject an error, because
  nothing reads co-located motion or reference pixels yet.
- The targets for B-picture clips (400 cycles per macroblock, 3.0
  reference bytes per output pixel, mean burst of 4 beats) cannot be
  measured until inter prediction exists.
- Timing at 425 MHz has not been measured. The RAM wrappers are
  behavioural and not yet mapped to ASAP7 macros, and there is no
  `synth` or `pnr` target yet.
- `make ci` takes 13 minutes on 8 cores, longer than the ten minutes
  aimed at. The mutant and top-level simulator builds dominate.
- A slice whose data starts at address 0 or 1 is untested: hv_bsf fetches
  from two bytes before the data address to learn the emulation-prevention
  state, and below address 0 that lead-in is not defined.
- The syntax class of the upper-row context has no room for both
  macroblocks of an MBAFF pair, and motion records carry no field parity
  yet.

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
