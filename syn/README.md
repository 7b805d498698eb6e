# Synthesis and timing

The block is synthesised for ASAP7 with the stock synthesis step of the
OpenROAD flow scripts (ORFS), and each netlist is timed in OpenROAD
before placement. Yosys reads the RTL through the slang front end with
`HV_ASAP7_MACROS` defined, so every RAM above 4,096 bits becomes ASAP7
fakeregfile or fakeram7 macros (see the memories section of the
microarchitecture document).

## Running

The targets are in `syn/Makefile.inc`, which the top-level Makefile
includes. They are not part of `make ci`. `FLOW_HOME` must point at the
`flow` folder of ORFS.

| Target | Action |
|---|---|
| `synth` | synthesis and timing of `hv_top` for every build in `SYN_TOP_BUILDS`, one after the other, then the report check |
| `syn_top_<build>` | synthesis and timing of one build without the check |
| `synth_unit UNIT=<unit>` | lint, synthesis, timing and report check of `hv_<unit>` |
| `place_unit UNIT=<unit>` | as above, then ORFS floorplan and placement, timed with estimated wires |
| `syn_summary` | the report check over the last unit runs |
| `ram_check` | RAM wrappers and `hv_fifo`, with and without macros, against reference models |
| `syn_clean` | removes `build/syn` |

| Variable | Default | Meaning |
|---|---|---|
| `SYN_CORES` | 2 | threads given to Yosys and OpenROAD |
| `SYN_TOP_BUILDS` | full avc | builds that `synth` runs |
| `SYN_BUILD` | build/syn | ORFS work folder |
| `SYN_NOABC` | 1 | 0 drops `-noabc` and writes to the `abc` variant folder |

Yosys runs single-threaded for most of a run, and a flat run of the full
build holds about 4 GB for more than an hour of CPU time, most of it in
the liberty mapping by ABC, so `synth` should be started in the
background.

A unit with its own list (`rtl/<unit>/hv_<unit>.f`) is read from that
list after `hv_pkg` and the common files. Without one, `syn/hv_flist.py`
starts at `hv_<unit>.sv` and collects every module it instantiates and
every package it imports, which relies on one module per file. The top
is read from `rtl/hv_<build>.f`, whose `-G` lines become the top
parameters.

ORFS writes to `build/syn/{logs,objects,reports,results}/asap7/<design>/base`,
where the design is `hv_<unit>`, `hv_top_full` or `hv_top_avc`. The
reports folder holds `synth_stat.txt` (Yosys cell statistics),
`hv_sta_synth.txt` (the figures that the check reads) and
`hv_sta_synth_paths.txt` (the worst paths in full).

## Settings

`syn/config.mk` is the ORFS design configuration for every run.

| Setting | Value | Reason |
|---|---|---|
| `SYNTH_HDL_FRONTEND` | slang | the RTL uses packages, packed structs and parameter arrays |
| `VERILOG_DEFINES` | `-D HV_ASAP7_MACROS` | selects the macro form of the RAM wrappers |
| `SYNTH_ARGS` | `-noabc` | skips the generic ABC pass of the Yosys `synth` script, which costs run time on the large units and the top |
| `ADDER_MAP_FILE` | empty | adders keep the Kogge-Stone map of the flow |
| `SYNTH_MEMORY_MAX_BITS` | 4096 | a larger array that is not a macro stops synthesis |
| `CORNER`, `CORNERS` | WC, WC BC | slow corner for mapping and setup, fast corner for hold |
| `WC_LIB_FILES`, `BC_LIB_FILES` | cell Liberty files and the macro Liberty files | |
| `ADDITIONAL_LEFS`, `ADDITIONAL_LIBS` | every macro the wrappers can select | |
| `MACRO_PLACE_HALO` | 2 2 | µm around each macro |
| `GDS_ALLOW_EMPTY` | `fake.*` | the macros have no layout |
| `PRE_CTS_TCL` | `syn/hv_time_resets.tcl` | restores reset timing once the reset net is buffered |

The liberty mapping by ABC runs with or without `-noabc`. With the
generic pass (`SYN_NOABC=0`, before the setup uncertainty was added),
hv_itq gained 67 ps of slack and hv_bsf 203 ps, area fell by less than
2 %, and the Yosys time of hv_itq grew from 328 s to 775 s.

The macro Liberty files have one characterisation (0.7 V, 25 °C), which
is read for both corners. Every macro has a clock-to-output delay of
218 ps and a setup time of 50 ps.

## Constraints

`syn/constraint.sdc` is used by every stage.

| Item | Value |
|---|---|
| `clk` period | 2353 ps (425 MHz) |
| input and output delay, max | 706 ps (30 % of the period) |
| input and output delay, min | 50 ps |
| input driver | BUFx2_ASAP7_75t_R |
| output load | 2 fF |

The delays apply to every port except `clk`. Two exceptions are made,
each with its reason in the file:

* Paths to asynchronous set and reset pins are false until clock tree
  synthesis, because the reset net has no buffers before placement.
  `hv_time_resets.tcl` removes the exception at the start of CTS.
* At the top, paths from `rst_n` are false. The port feeds only the
  two-stage synchroniser, whose release is synchronous.

## Netlist timing

`syn/hv_sta.tcl` loads the synthesised netlist with both corners and
adds a setup uncertainty of 200 ps, which stands for the wires and clock
skew that the netlist lacks. Net delays come from pin capacitance alone
and clocks are ideal. Only data pins are timed, because of the reset
exception above. The report gives:

* standard cell count and area, macro count and area;
* worst setup slack at WC, total negative slack, failing endpoints, and
  the start point, end point and logic levels of the worst path;
* the worst setup slack of the paths that end in each top-level
  instance (each unit at the top, each sub-block in a unit run);
* the worst setup slack of internal, in2reg, reg2out and in2out paths;
* the worst hold slack at BC, for information only, because hold is
  repaired after CTS.

`syn/hv_sta_check.py` reads the reports, prints the table, and fails when
a report or one of its lines is missing, when a line cannot be parsed or
when any setup slack is negative. At the top it also requires a line for
every unit in `SYN_TOP_UNITS`.

Port paths of a unit run depend on the 30 % budgets, which are an
assumption about the neighbouring unit. They are settled by the top run,
where only the block's own ports keep a budget.

## Results

Slack is in ps at a 2353 ps period with the 200 ps uncertainty, and area
is in µm² of standard cells and macros together. The figures move with
the RTL.

### Units

Measured with `make synth_unit UNIT=<unit>`. The internal column covers
register and macro to register and macro paths, and the path is the
worst one over all classes.

| Unit | Standard cells | Macros | Area | Worst slack | Internal | in2reg | reg2out | in2out | Failing endpoints | Worst path |
|---|---|---|---|---|---|---|---|---|---|---|
| hv_itq | 72,223 | 12 | 10,518 | 501.4 | 501.4 | 957.7 | 966.0 | none | 0 | `u_deq.level_s3[3][8]` to `u_deq.product_s4[0][119]` |
| hv_ipred | 63,720 | 3 | 8,563 | 475.9 | 972.3 | 1016.3 | 791.7 | 475.9 | 0 | `nbr_ipred_unf_up_valid` to `ipred_nbr_unf_up_ready` |
| hv_dbf | 139,348 | 10 | 19,934 | 322.3 | 888.7 | 322.3 | 997.8 | 460.1 | 0 | `cmd_pic_cfg[346]` to `u_wr.tile_chroma_above[39]` |
| hv_mif | 15,791 | 0 | 2,166 | 396.1 | 1196.3 | 588.8 | 938.7 | 396.1 | 0 | `cmd_mif_drain` to `mif_cli_rd_req_ready[2]` |
| hv_nbr | 135,130 | 4 | 19,588 | 442.0 | 872.1 | 715.2 | 442.0 | none | 0 | `u_flt.b_done[1]` to `nbr_dbf_flt_wr_ready` |
| hv_cmd | 78,221 | 5 | 12,270 | 777.7 | 777.7 | 877.7 | 1158.7 | none | 0 | `u_fetch.fetch_pic_next[411]` to `u_ctx.ctx_seq[510]` |
| hv_bsf | 9,401 | 2 | 1,612 | -143.9 | 507.4 | -143.9 | 253.5 | none | 1 | `vld_bsf_start[2]` to `u_fetch.active` |
| hv_vld | 129,491 | 0 | 17,302 | -701.1 | 533.8 | -125.2 | 44.0 | -701.1 | 1477 | `bsf_vld_view[66]` to `vld_bsf_consume_bits[2]` |

The rows above for hv_bsf, hv_vld, hv_ipred and hv_nbr were measured on
the RTL before the bitstream window rework, the marker search and the
inter links. The later runs of the same target are below. Cell counts
are standard cells.

| Unit | Standard cells | Macros | Worst slack | Failing endpoints | Worst path |
|---|---|---|---|---|---|
| hv_bsf | 17,460 | 2 | 338.8 | 0 | |
| hv_vld | | 0 | -524.7 | | `bsf_vld_view` to `vld_bsf_consume_bits` |
| hv_ipred | 74,500 | 3 | 413.9 | 0 | `interp_ipred_pred_valid` to `ipred_interp_pred_ready` |
| hv_nbr | 194,918 | 6 | 285.5 | 0 | `u_unf.b_done` to `nbr_ipred_unf_wr_ready` |
| hv_cabac | 59,488 | 0 | 50.6 | 0 | an input to a register (register to register 501.8) |
| hv_mvp | 101,481 | 5 | 313.7 | 0 | port to port (register to register 676.7) |
| hv_mcf | 120,789 | 16 | 392.9 | 0 | an input to a register (register to register 616.5) |
| hv_interp | 144,106 | 0 | 949.2 | 0 | in the vertical filter |

`make synth_unit` fails for hv_vld, and failed for hv_bsf before the
marker search registered its start. Both failures lie on the
bitstream window loop, from the view of hv_bsf through the decoders of
hv_vld to `vld_bsf_consume_bits` and back into the window and fetch
state of hv_bsf. At unit level the loop also carries both 706 ps port
budgets.

`make ram_check` passes for every RAM size in `SYN_RAM_CHECKS` and every
FIFO size in `SYN_FIFO_CHECKS`, with and without the macros.

### Whole design

Measured with `make syn_top_full`, the first half of `make synth`, on the
RTL before `hv_fifo` moved storage above 4,096 bits into `hv_ram_1r1w`.
That run still holds the 4,640-bit write-data FIFO of hv_dbf in flops, so
it has 32 macros where the current RTL has 36.

| Build | Standard cells | Macros | Area | Worst slack | Failing endpoints | Worst path |
|---|---|---|---|---|---|---|
| full | 570,735 | 32 | 83,182 | 154.8 | 0 | `u_bsf.u_window.head_zeros[1]` to `u_vld.u_coef.collect[839]` (41 levels) |
| avc | not run | | | | | |

| Instance | u_cmd | u_mif | u_bsf | u_vld | u_itq | u_ipred | u_dbf | u_nbr |
|---|---|---|---|---|---|---|---|---|
| Worst slack, full | 301.1 | 538.0 | 165.0 | 154.8 | 397.8 | 654.9 | 390.6 | 321.9 |

The internal paths give the worst slack, and the port classes of the
full build have 1206.5 ps (in2reg) and 1152.3 ps (reg2out). The bitstream
window loop, which fails at unit level under the two port budgets, meets
timing in the flat netlist. Yosys took 2 h 19 min of wall time and
68 min of CPU time on a shared machine and peaked at 4.0 GB. The avc
build was not run, so `make synth` as a whole has not completed.
