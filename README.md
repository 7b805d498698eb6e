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
cover them). The register map is also in `include/hv_regs.h`.

## Builds

| Build | AXI data | Standards | File list |
|---|---|---|---|
| full | 128 bits | every standard | `rtl/hv_full.f` |
| avc | 64 bits | H.264 and JPEG | `rtl/hv_avc.f` |

## Features that work now

Nothing has been integrated end to end yet.

## Measured results

None yet.

## Known issues

- Only H.264 CAVLC intra pictures are being built. CABAC, inter
  prediction (hv_cabac, hv_mvp, hv_mcf, hv_interp), field and MBAFF
  pictures, MPEG-2, MPEG-4 and JPEG are not built, and their descriptors
  complete with UNSUPPORTED.

## Testing

```
make ci
```

runs `lint`, `test`, `elab` and `mutants`. It needs Verilator, slang,
Yosys, g++ and ffmpeg with libx264 (`.ci/run` installs the Debian
packages).
