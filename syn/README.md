# Synthesis and timing

The block is synthesised for ASAP7 with the stock OpenROAD flow scripts
(ORFS) and its asap7 platform. Yosys reads the RTL through the slang
frontend with `HV_ASAP7_MACROS` defined, which turns every RAM above
4,096 bits into ASAP7 fakeram or fakeregfile macros, and OpenROAD then times the mapped
netlist against one 425 MHz clock. Every unit can be run on its own, and
the top is run from the file list of a build (`rtl/hv_full.f` or
`rtl/hv_avc.f`).

## Running

The targets are in `syn/Makefile.inc`. They run from the repository root,
either through the top-level Makefile when it includes the fragment or
directly with `make -f syn/Makefile.inc`. `FLOW_HOME` must point at the
`flow` folder of ORFS.

| Target | Action |
|---|---|
| `synth_unit UNIT=<unit>` | lint, synthesis and netlist timing of `hv_<unit>` |
| `place_unit UNIT=<unit>` | as above, then ORFS floorplan and placement, timed with estimated wires |
| `synth` | synthesis and netlist timing of `hv_top` |
| `syn_summary` | one line per unit from the last runs |
| `ram_check` | RAM wrappers with and without macros against a reference model |
| `syn_clean` | removes `build/syn` |

| Variable | Default | Meaning |
|---|---|---|
| `SYN_CORES` | 2 | threads given to OpenROAD |
| `SYN_TOP_BUILD` | full | build whose file list `synth` reads (full or avc) |
| `SYN_BUILD` | build/syn | ORFS work folder |
| `SYN_NOABC` | 1 | 0 drops `-noabc` and writes to the `abc` variant folder |

A unit with its own list (`rtl/<unit>/hv_<unit>.f`) is read from that
list after `hv_pkg` and the common files. Without one, `syn/hv_flist.py`
starts at `hv_<unit>.sv` and collects every module it instantiates and
every package it imports, relying on one module per file with the file
named after the module. A unit is synthesised only after
`verilator --lint-only -Wall` passes on the same files.

ORFS writes to `build/syn/{logs,objects,reports,results}/asap7/<design>/<variant>`,
where the design is `hv_<unit>`, `hv_top_full` or `hv_top_avc` and the
variant is `base` (or `abc` with `SYN_NOABC=0`). The reports folder
holds `synth_stat.txt` (Yosys cell statistics),
`hv_sta_synth.txt` (the figures listed under Measurement) and `hv_sta_synth_paths.txt`
(the worst paths in full), and `place_unit` adds the same pair for the
`place` stage.

## Configuration

`syn/config.mk` is the ORFS design configuration for every run.

| Setting | Value | Reason |
|---|---|---|
| `SYNTH_HDL_FRONTEND` | slang | the RTL uses packages, packed structs and unpacked parameter arrays |
| `VERILOG_DEFINES` | `-D HV_ASAP7_MACROS` | selects the macro bodies of the RAM wrappers |
| `SYNTH_ARGS` | `-noabc` | see below |
| `ADDER_MAP_FILE` | empty | adders stay with the Kogge-Stone map of the flow |
| `SYNTH_MEMORY_MAX_BITS` | 4096 | a larger array that is not a macro stops synthesis |
| `CORNER` | WC | corner of the Yosys and ABC mapping |
| `CORNERS` | WC BC | corners OpenROAD reads |
| `ADDITIONAL_LEFS`, `ADDITIONAL_LIBS` | every macro the wrappers can select | |
| `MACRO_PLACE_HALO` | 2 2 | µm around each macro |
| `GDS_ALLOW_EMPTY` | `fake.*` | the macros have no layout |
| `PRE_CTS_TCL` | `syn/hv_time_resets.tcl` | restores reset timing |

`-noabc` skips the generic ABC pass inside the Yosys `synth` script. The
liberty ABC mapping of the flow runs in either case, so the flag trades
quality of results for run time and is not needed for correctness on
asap7.

| Unit | Setting | Worst setup slack (ps) | Yosys area with macros (µm²) | Yosys CPU time (s) |
|---|---|---|---|---|
| hv_itq | `-noabc` | 845.0 | 10304 | 328 |
| hv_itq | generic ABC | 911.6 | 10228 | 775 |
| hv_bsf | `-noabc` | 56.1 | 1602 | 65 |
| hv_bsf | generic ABC | 259.2 | 1572 | 69 |

Measured with `make synth_unit UNIT=<unit>` and `SYN_NOABC=0` for the
second row of each pair. The default stays `-noabc` to keep the larger
units and the top within a few tens of minutes, and the reported slack is
the lower of the two.

## Corners

| Corner | Standard cells | Use |
|---|---|---|
| WC | RVT, SS, 0.63 V, 100 °C | mapping, setup |
| BC | RVT, FF, 0.77 V, 25 °C | hold |

The fakeram libraries have one characterisation (0.7 V, 25 °C), which is
read for both corners, so macro delays do not move with the corner. Every
macro has a clock-to-output delay of 218 ps and a setup time of 50 ps.

## Constraints

`syn/constraint.sdc` holds one clock.

| Item | Value |
|---|---|
| `clk` period | 2353 ps (425 MHz) |
| input and output delay, max | 706 ps (30 % of the period) |
| input and output delay, min | 50 ps |
| input driver | BUFx2_ASAP7_75t_R |
| output load | 2 fF |

The delays apply to every port except `clk`, `rst_n` included. Two
exceptions are made, each with its reason in the file:

* Paths to asynchronous set and reset pins are false until clock tree
  synthesis. The reset net has no buffers before placement, so its
  recovery and removal checks mean nothing, and `hv_time_resets.tcl`
  removes the exception at the start of CTS.
* At the top, paths from `rst_n` are false. The port feeds only the
  two-stage synchroniser, whose release is synchronous.

## Measurement

`syn/hv_sta.tcl` loads the synthesised netlist (`1_synth.odb`) in
OpenROAD with both corners. No parasitics are estimated, so net delays
come from pin capacitance alone and clocks are ideal. The slack is
therefore optimistic by the wire delay that placement adds. It reports:

* standard cell count and area, macro count and area;
* worst setup slack, total negative slack and failing endpoints at WC;
* start point, end point and logic levels (cells between them) of the
  worst setup path;
* worst setup slack at WC of each path class: internal (register or
  macro to register or macro), in2reg, reg2out and in2out;
* worst hold slack at BC, before any hold repair.

Port paths depend on the 30 % budgets, which are an assumption about the
neighbouring unit. A port path that fails at unit level is a real path
only once the neighbour is added, and it is settled in the top run.

## RAM macros

`hv_ram_1r1w` and `hv_ram_sp` keep their behavioural arrays unless
`HV_ASAP7_MACROS` is defined and the array holds more than 4,096 bits.
Then `hv_ram_1r1w` is built from fakeregfile macros (one read port, one
write port) and `hv_ram_sp` from fakeram7 macros (one port, no write
mask). The wrapper picks the macro whose tiling covers WIDTH x DEPTH with
the least area, counting the 2 µm halo around each tile, so a few large
macros win over many small ones. Width is tiled with zero padding, depth
with a row select taken from the upper address bits, and the row of the
last read is registered so that the output holds while no read is made.

| Family | Sizes (depth x width) |
|---|---|
| fakeregfile (1R1W) | 32x46, 64x64, 128x64 |
| fakeram7 (single port) | 64x21, 64x25, 64x28, 64x256, 128x64, 256x32, 256x34, 256x256, 2048x39 |

The wrappers rely on these behaviours of the macros, which the models in
`rtl/common/asap7/` implement and which must be confirmed for any real
memory that replaces them:

* the enables (`ce_in`, `we_in`, `ren_in`, `wen_in`) are active high and
  the write mask of the fakeregfile is tied to all ones;
* a fakeregfile read of the address being written in the same cycle
  returns the old word;
* the read data of both families holds until the next read, and a
  fakeram write leaves it unchanged.

Normal simulation does not read the models, because without the define
the wrappers keep their arrays. `ram_check` simulates each size in `SYN_RAM_CHECKS` with Verilator, once
with the behavioural array and once with the macros and their models,
and compares the read data every cycle against a reference model of the
wrapper. Any mismatch fails the target.

## Results

Figures are from `make synth_unit UNIT=<unit>` (netlist timing, WC, no
wire load, ideal clocks) on the sources in the tree when the target last
ran, so they move with the RTL. Slack is in ps at a 2353 ps period.

### Units after synthesis

The internal column covers register and macro to register and macro
paths. The worst path is the one with the least slack over all classes,
and its levels are the cells between its start and end points.

| Unit | Standard cells | Macros | Worst slack | Internal | in2reg | reg2out | in2out | Failing endpoints | Worst path | Levels |
|---|---|---|---|---|---|---|---|---|---|---|
| hv_bsf | 9401 | 2 | 56.1 | 707.4 | 56.1 | 453.5 | none | 0 | `vld_bsf_start[2]` to `u_fetch.active` | 26 |
| hv_vld | 129680 | 0 | -544.8 | 708.4 | 64.1 | 132.6 | -544.8 | 6 | `bsf_vld_view[153]` to `vld_bsf_consume_bits[0]` | 32 |
| hv_itq | 72356 | 12 | 845.0 | 845.0 | 1157.7 | 1166.0 | none | 0 | `u_deq.beat_s4[7]` to `u_deq.data_s5[6]` | 34 |
| hv_ipred | 64716 | 3 | 678.1 | 1158.0 | 1217.5 | 986.5 | 678.1 | 0 | `nbr_ipred_unf_up_valid` to `ipred_nbr_unf_up_ready` | 6 |
| hv_dbf | 161470 | 6 | 478.5 | 1080.6 | 478.5 | 1160.9 | 628.2 | 0 | `cmd_pic_cfg[346]` to `u_wr.tile_chroma_above[39]` | 20 |
| hv_mif | 16225 | 0 | 625.3 | 1483.4 | 883.8 | 1099.9 | 625.3 | 0 | `cmd_mif_drain` to `mif_cli_rd_req_ready[0]` | 9 |
| hv_nbr | 134968 | 4 | 580.9 | 1042.6 | 921.0 | 580.9 | none | 0 | `u_flt.b_done[0]` to `nbr_dbf_flt_wr_ready` | 22 |
| hv_cmd | 77994 | 5 | 892.0 | 892.0 | 972.8 | 1319.9 | none | 0 | `u_fetch.fetch_pic_next[410]` to `u_ctx.ctx_seq[63]` | 26 |

hv_vld misses 425 MHz on its port-to-port path from the bitstream view
(`bsf_vld_view[153]`, bit 60 of `window`) through the decoder to
`vld_bsf_consume_bits`. At unit level that path has 941 ps, the period
less both port budgets. Of the units that pass, hv_bsf has the smallest
margin, 56 ps on the path from `vld_bsf_start` into its fetch state.

### Units after placement

`make place_unit UNIT=bsf` gives hv_bsf a worst setup slack of 43.9 ps
(in2reg, `vld_bsf_start[2]` to `u_fetch.active`, 25 levels) and an
internal slack of 359.9 ps (`u_unstuff.group[0]` to
`u_unstuff.end_tail_bits[31]`), with wires estimated from the placement
and ideal clocks. The estimated wires cost the internal paths about
350 ps against the netlist figure, a first estimate of the margin that the
netlist figures above need.

### RAM mapping

| Unit | Instance | Depth x width | Macros | Bits used |
|---|---|---|---|---|
| hv_bsf | `u_fetch.u_buffer` | 64 x 128 | 2 fakeregfile_64x64 | 100 % |
| hv_itq | `u_bank_even`, `u_bank_odd` | 32 x 256 each | 6 fakeregfile_32x46 each | 93 % |
| hv_ipred | `u_res_ram` | 48 x 144 | 3 fakeregfile_64x64 | 56 % |
| hv_dbf | `u_filt.u_in.u_in_ram` | 64 x 128 | 2 fakeregfile_64x64 | 100 % |
| hv_dbf | `u_nv12.u_gather_ram` | 256 x 128 | 4 fakeregfile_128x64 | 100 % |
| hv_nbr | `u_flt.u_ra_ram`, `u_flt.u_wb_ram` | 64 x 128 each | 2 fakeregfile_64x64 each | 100 % |
| hv_cmd | `u_ctx.u_cpl_ram` | 128 x 70 | 2 fakeregfile_128x64 | 55 % |
| hv_cmd | `u_regs.u_dpb_lo` | 272 x 24 | 3 fakeregfile_128x64 | 27 % |

The arrays of exactly 4,096 bits stay in flops: the four 16 x 256
coefficient RAMs of hv_vld and the two 32 x 128 RAMs of `u_unf` in
hv_nbr. No unit instantiates `hv_ram_sp`.
