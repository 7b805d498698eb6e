# Synthesis and timing

The block is synthesised for ASAP7 bottom up. Each unit under `hv_top`
is synthesised on its own with the stock synthesis step of the OpenROAD
flow scripts (ORFS) and timed in OpenROAD before placement. `hv_top` is
then synthesised with its units as black boxes, and OpenSTA links the
unit netlists under the top netlist and times the whole design, so every
path between units, loops through two units included, is timed at the
slow corner. Yosys reads the RTL through the slang front end with
`HV_ASAP7_MACROS` defined, so every RAM above 4,096 bits becomes ASAP7
fakeregfile or fakeram7 macros (see the memories section of the
microarchitecture document).

## Running

The targets are in `syn/Makefile.inc`, which the top-level Makefile
includes. They are not part of `make ci`. `FLOW_HOME` must point at the
`flow` folder of ORFS.

| Target | Action |
|---|---|
| `synth` | every unit run, the top runs and the linked timing of every build in `SYN_TOP_BUILDS`, then the report check |
| `syn_units` | the unit runs of every build, each with its own timing report, and the linked timing of hv_dbf |
| `syn_link_<build>` | the top run of one build and the linked timing, after the unit runs it needs |
| `synth_unit UNIT=<unit>` | lint, synthesis, timing and report check of `hv_<unit>` |
| `place_unit UNIT=<unit>` | as above, then ORFS floorplan and placement, timed with estimated wires |
| `syn_summary` | the report check over the unit runs of `syn_units` |
| `ram_check` | RAM wrappers and `hv_fifo`, with and without macros, against reference models |
| `syn_param_check` | the parameter check of the linked timing on a hand-made netlist pair |
| `syn_clean` | removes `build/syn` |

| Variable | Default | Meaning |
|---|---|---|
| `SYN_JOBS` | 6 | unit runs that `synth` starts side by side |
| `SYN_CORES` | 2 | threads given to Yosys and OpenROAD |
| `SYN_TOP_BUILDS` | full avc | builds that `synth` runs |
| `SYN_TOP_UNITS` | every unit instance of `hv_top` | instances that the linked report must hold |
| `SYN_BUILD` | build/syn | ORFS work folder |
| `SYN_NOABC` | 1 | 0 drops `-noabc` and writes to the `abc` variant folder |

`synth` runs the units of both builds side by side with
`make -j$(SYN_JOBS)`. A unit whose parameters in `hv_top` depend on
`AVC_BUILD` runs once per build, with the parameters that the build gives
it, and every other unit runs once for both builds.

| Unit | Parameters set by `hv_top` | Designs |
|---|---|---|
| hv_vld | `MPEG2_EN` | `hv_vld_full`, `hv_vld_avc` |
| hv_cmd | `AVC_BUILD` | `hv_cmd_full`, `hv_cmd_avc` |
| hv_mif | `AXI_DW` (128 or 64) | `hv_mif_full`, `hv_mif_avc` |
| hv_mvp | `MPEG2_EN` | `hv_mvp_full`, `hv_mvp_avc` |
| hv_itq | `MPEG2_EN` | `hv_itq_full`, `hv_itq_avc` |
| hv_ipred | `INTER_EN` (1 in both builds), `MPEG2_EN` | `hv_ipred_full`, `hv_ipred_avc` |

`MPEG2_EN` is 0 in the avc build. hv_bsf, hv_mcf, hv_nbr, hv_interp
and hv_dbf take no parameters from `hv_top`, and no unit passes
`AVC_BUILD` further down, so their netlists serve both builds. The whole
run starts hv_dbf_filt first, because it takes longest. hv_cabac is inside hv_vld (`u_vld.u_cabac.u_cabac`) and is synthesised
with it. hv_dbf is split
one level further, because a flat run of it needs about 5 GB: its blocks
`hv_dbf_filt`, `hv_dbf_wr`, `hv_dbf_nv12` and `hv_dbf_out` run on their
own, `hv_dbf` is synthesised with them as black boxes, and OpenSTA links
them under `hv_dbf` for the unit figure, with the port budgets at the
ports of hv_dbf (`hv_sta_linked.txt` in the reports folder of hv_dbf). Each top run
(`hv_top_full`, `hv_top_avc`) keeps only `hv_top`'s own cells, the
reset synchroniser among them. ORFS decides whether a netlist is out of
date, so a second `synth` repeats only the runs whose sources changed,
and the unit timing is repeated when the constraints change. Note that
ORFS does not see a change of `syn/config.mk` alone, so a unit whose
parameters change there must be run again by removing its folders under
`build/syn`.

A unit with its own list (`rtl/<unit>/hv_<unit>.f`) is read from that
list after `hv_pkg` and the common files. Without one, `syn/hv_flist.py`
starts at `hv_<unit>.sv` and collects every module it instantiates and
every package it imports, which relies on one module per file. The top
is read from `rtl/hv_<build>.f`, whose `-G` lines become the top
parameters.

ORFS writes to `build/syn/{logs,objects,reports,results}/asap7/<design>/base`.
The reports folder of a unit holds `synth_stat.txt` (Yosys cell
statistics), `hv_sta_synth.txt` (the figures that the check reads) and
`hv_sta_synth_paths.txt` (the worst paths in full). The reports folder of
a top run holds `hv_sta_linked.txt`, `hv_sta_linked_paths.txt`,
`hv_sta_linked.log` and the run time and memory of the linked timing
(`hv_sta_linked_time.txt`).

## Settings

`syn/config.mk` is the ORFS design configuration for every run.

| Setting | Value | Reason |
|---|---|---|
| `SYNTH_HDL_FRONTEND` | slang | the RTL uses packages, packed structs and parameter arrays |
| `VERILOG_DEFINES` | `-D HV_ASAP7_MACROS` | selects the macro form of the RAM wrappers |
| `SYNTH_ARGS` | `-noabc` | skips the generic ABC pass of the Yosys `synth` script, which costs run time on the large units and the top |
| `ADDER_MAP_FILE` | empty | adders keep the Kogge-Stone map of the flow |
| `SYNTH_MEMORY_MAX_BITS` | 4096 | a larger array that is not a macro stops synthesis |
| `SYNTH_BLACKBOXES` | every unit, top run only | the units come from their own runs |
| `VERILOG_TOP_PARAMS` | the `-G` lines of the build's list at the top, `HV_BUILD_PARAMS_<unit>` in a per-build unit run | a unit run has the parameters that `hv_top` gives the unit |
| `SYNTH_CANONICALIZE_TCL` | `syn/hv_unit_params.tcl`, unit runs only | writes the parameter record of the netlist |
| `CORNER`, `CORNERS` | WC, WC BC | slow corner for mapping and setup, fast corner for hold |
| `WC_LIB_FILES`, `BC_LIB_FILES` | cell Liberty files and the macro Liberty files | |
| `ADDITIONAL_LEFS`, `ADDITIONAL_LIBS` | every macro the wrappers can select | |
| `MACRO_PLACE_HALO` | 2 2 | µm around each macro |
| `GDS_ALLOW_EMPTY` | `fake.*` | the macros have no layout |
| `CORE_UTILIZATION`, `CORE_ASPECT_RATIO`, `PLACE_DENSITY` | 40, 1, 0.55 | a square core, used only for unit runs |
| `PRE_CTS_TCL` | `syn/hv_pre_cts.tcl` | restores reset timing once the reset net is buffered (`syn/hv_time_resets.tcl`) and allows the hold buffers (`syn/hv_hold_cells.tcl`) |
| `PRE_GLOBAL_ROUTE_TCL` | `syn/hv_hold_cells.tcl` | allows the hold buffers in the hold repair after global routing |
| `IO_PLACER_H`, `IO_PLACER_V`, `PLACE_PINS_ARGS` | M4 M6, M5 M7, one track apart, hv_dbf_wr and hv_nbr only | these units have more ports than the edge of their die holds on M4 and M5 two tracks apart |

The liberty mapping by ABC runs with or without `-noabc`. With the
generic pass (`SYN_NOABC=0`, before the setup uncertainty was added),
hv_itq gained 67 ps of slack and hv_bsf 203 ps, area fell by less than
2 %, and the Yosys time of hv_itq grew from 328 s to 775 s.

The platform leaves every cell with `xp` in its name out of the flow,
which takes in the hold buffers `HB1xp67` to `HB4xp67`. Without them the
hold repair after clock tree synthesis pads the input paths, whose 50 ps
minimum delay is far below the clock insertion delay at the fast corner,
with chains of `BUFx2`. In hv_mif, whose hold failed at 1,426 endpoints
by up to 169 ps after clock tree synthesis, the repair reached its buffer
limit and the stage stopped with an error. With the hold buffers it
inserts 1,957 of them and meets hold. The two stages
that repair hold therefore rewrite the list of cells to leave out without
the hold buffers before they apply it. Synthesis still leaves them out.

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

A unit port on a path that runs through the logic of a neighbouring
unit without a register, such as the bitstream window loop between
hv_bsf and hv_vld, gets the delay that the linked design measures on
that path instead of the budget. The file lists these as
`hv_port_delay <module> input|output <port> <ps>` calls, each below a
comment that names the path. An input delay is the arrival at the port
in the linked design, and an output delay is the rest of the path from
the port to its end point, with the setup time. A call whose port does
not exist stops the run. The overrides act only in unit runs, because
the linked design times these paths whole.

## Netlist timing

`syn/hv_sta.tcl` loads a unit netlist with both corners, and
`syn/hv_sta_linked.tcl` has OpenSTA read the unit netlists and the top
netlist of one build, link them under `hv_top` and read the constraints
with the slow corner only. Both add a setup uncertainty of 200 ps, which
stands for the wires and clock skew that the netlist lacks. Net delays
come from pin capacitance alone and clocks are ideal. Only data pins are
timed, because of the reset exception above. A report gives:

* standard cell count and area, macro count and area;
* worst setup slack at WC, total negative slack, failing endpoints, and
  the start point, end point and logic levels of the worst path;
* the worst setup slack of the paths that end in each top-level
  instance (each sub-block in a unit run, each unit in the linked
  design);
* the worst setup slack of internal, in2reg, reg2out and in2out paths;
* in a unit run, the worst hold slack at BC, for information only,
  because hold is repaired after CTS;
* in the linked design, the leaf cells of each unit instance, the 40
  worst paths that leave a unit (start point, end point, slack and the
  units passed in order), and for every unit port on those paths the
  input or output delay that the path gives.

Before it links anything, `hv_sta_linked.tcl` compares the parameters of
every black box with those of the netlist linked for it. Yosys writes
the parameter values of a black box on its instance (`#( .NAME(value) )`),
defaults and local parameters included. A unit netlist keeps no record
of its own parameters, so the canonicalize step of every unit run
elaborates the unit once more as a black box under a probe module and
writes the probe to `hv_params.v` in the results folder, in the same
form. The check reads the black boxes of the top netlist and of every
unit netlist (the blocks inside hv_dbf), and the run stops with a
message that names the instance, the parameter and both values when:

* a value differs, or a parameter is on only one side;
* the netlist of a black box with parameters is not linked or has no
  `hv_params.v`, or the record cannot be read;
* `hv_params.v` is newer than the netlist, which means it belongs to a
  later run that did not complete;
* two linked netlists define the same unit.

A unit netlist made before the record was added has none and must be
synthesised again. `make syn_param_check` runs the check on a hand-made
pair, a top whose black box has `MODE` 1 and a leaf netlist with its
record. The leaf made with `MODE` 0 must stop the linked run with the
message on `MODE`, and the leaf made with `MODE` 1 must pass and give a
report. Either outcome otherwise fails the target.

The cross-unit paths are found per unit, as the 20 worst end points of
the paths through its output pins. The port delays of a port are the
largest over those paths, and they are the figures that the overrides
in the constraints take.

`syn/hv_sta_check.py` reads the reports, prints the table, and fails when
a report or one of its lines is missing, when a line cannot be parsed or
when any setup slack is negative, cross-unit paths included. For the
linked design it also needs a slack line and a non-zero cell count for
every instance in `SYN_TOP_UNITS`. A unit without parameters whose
netlist is left out of the link is linked as an empty black box, so it
is printed as `not placed` and fails the check with its own message,
apart from any timing failure. A build
that leaves a unit out therefore never passes as complete, and the list
is not shortened to make it pass.

## Results

Slack is in ps at a 2353 ps period with the 200 ps uncertainty, and area
is in µm² of standard cells and macros together. The figures below
come from two runs of `make synth` (`SYN_CORES` 2), and the report check
passes on the reports of both. The first started from an empty
`build/syn` on the RTL before the field access of hv_mcf to buffers
stored in frame order (`SYN_JOBS=4`, 59 min 2 s wall on a machine shared
with simulations, +206.4 ps linked in the full build and +161.9 ps in
the avc build). The second ran on the current RTL in a copy of the first
run's build folder, so only hv_mcf was synthesised again, and the linked
timing of both builds was repeated (`SYN_JOBS=3`, 25 min 27 s wall).
Every row of the unit table and the whole-design figures are those of
the current RTL. The figures
move with the RTL.

### Run time and memory

The table is that of an earlier whole run from an empty `build/syn`. It took 1 h 24 min 20 s wall from the first unit run to the report
check. The machine was shared with other work, at a load average of 2.6
to 15.2 (9.0 on average, sampled every 30 s), and the memory in use on
the whole machine peaked at 14.4 GB. hv_dbf_filt sets the run time,
because hv_dbf, the linked timing of hv_dbf and both linked runs of the
top wait for it. The linked timing of the two builds then ran side by
side in 6 min 3 s and 6 min 6 s wall, 6.7 GB each. The synthesis steps
of all designs together took 210 min of CPU time.

| Design | Wall, min | CPU, min | Peak memory, GB |
|---|---|---|---|
| hv_dbf_filt | 74.0 | 59.3 | 4.71 |
| hv_mcf | 49.9 | 35.8 | 0.81 |
| hv_vld | 45.6 | 32.8 | 1.45 |
| hv_interp | 17.6 | 9.6 | 0.75 |
| hv_nbr | 14.0 | 9.3 | 1.07 |
| hv_itq_full | 11.7 | 10.3 | 0.74 |
| hv_itq_avc | 10.1 | 10.3 | 0.74 |
| hv_mvp_full | 7.5 | 7.7 | 0.79 |
| hv_mvp_avc | 7.9 | 6.6 | 0.76 |
| hv_cmd_full | 6.6 | 5.8 | 0.66 |
| hv_cmd_avc | 6.7 | 5.4 | 0.65 |
| hv_ipred_full | 4.8 | 4.1 | 0.55 |
| hv_ipred_avc | 4.4 | 4.4 | 0.56 |
| hv_dbf_wr | 2.3 | 2.3 | 0.52 |
| hv_bsf | 1.9 | 1.9 | 0.36 |
| hv_mif_full | 1.2 | 1.1 | 0.36 |
| hv_mif_avc | 1.2 | 1.2 | 0.36 |
| hv_dbf_out | 0.9 | 0.9 | 0.37 |
| hv_dbf_nv12 | 0.8 | 0.8 | 0.34 |
| hv_dbf, hv_top_full, hv_top_avc | 0.1 each | 0.1 each | 0.17 |

The figures are the sums of the ORFS synthesis logs of each design
(canonicalize, Yosys and the conversion to `1_synth.odb`), with the
largest peak of the three. The unit timing runs are not included,
because their logs give no time.

### Units

The internal column covers register and macro to register and macro
paths, and the worst path is the worst one over all classes. Port paths
carry the 30 % budgets at both ends, apart from the window and offset
ports of hv_bsf and hv_vld, which take the overrides in
`hv_port_delays.sdc`. Hold is the worst hold slack at the fast corner.

| Design | Standard cells | Macros | Area | Worst slack | Internal | in2reg | reg2out | in2out | Hold | Worst path |
|---|---|---|---|---|---|---|---|---|---|---|
| hv_bsf | 20,138 | 2 | 3,035 | +209.3 | +537.3 | +242.2 | +209.3 | none | +7.2 | `u_window.marker_seen` to `bsf_vld_win[8]` (2 levels) |
| hv_vld_full | 320,221 | 40 | 47,273 | +131.7 | +206.5 | +131.7 | +178.0 | +223.3 | -2.3 | `bsf_vld_win[590]` to `u_mcu.u_jpeg.u_tbl.u_ac_sym.rd_data[18]` (40 levels) |
| hv_vld_avc | 297,855 | 34 | 43,372 | +135.5 | +210.0 | +135.5 | +304.0 | +365.1 | -2.3 | `bsf_vld_win[608]` to `u_mcu.u_jpeg.u_tbl.u_ac_sym.rd_data[9]` (35 levels) |
| hv_mcf | 167,283 | 16 | 24,786 | +409.9 | +653.1 | +409.9 | +436.6 | +598.7 | +19.3 | `cmd_pic_cfg[455]` to `u_setup.s2_mb_index[17]` (21 levels) |
| hv_nbr | 239,238 | 6 | 34,341 | +330.9 | +758.8 | +436.2 | +330.9 | none | -1.9 | `u_syn.b_done[0]` to `nbr_vld_syn_wr_ready` (23 levels) |
| hv_interp | 152,909 | 0 | 20,401 | +914.7 | +914.7 | +1,031.3 | +1,088.8 | none | +48.1 | `u_vfilt.mid_half_s3[192]` to `u_vfilt.half_j_s4[272]` (25 levels) |
| hv_mvp_full | 148,408 | 5 | 21,626 | +320.6 | +761.8 | +327.0 | +800.5 | +320.6 | -0.6 | `vld_mvp_mb_valid` to `mvp_nbr_mot_up_ready` (8 levels) |
| hv_mvp_avc | 138,386 | 5 | 20,392 | +255.3 | +693.7 | +255.3 | +921.6 | +421.8 | -1.9 | `cmd_pic_cfg[216]` to `cfg_field_poc[62]` (26 levels) |
| hv_itq_full | 149,520 | 12 | 20,614 | +248.5 | +248.5 | +951.4 | +966.0 | none | +13.4 | `u_jpeg.u_idct.u_tp.col_data[95]` to `u_jpeg.u_idct.u_col.odd_s1[126]` (39 levels) |
| hv_itq_avc | 149,282 | 12 | 20,591 | +231.2 | +231.2 | +951.4 | +966.0 | none | +13.4 | `u_jpeg.u_idct.u_tp.col_data[126]` to `u_jpeg.u_idct.u_col.odd_s1[29]` (38 levels) |
| hv_ipred_full | 78,770 | 8 | 11,029 | +476.5 | +988.8 | +996.4 | +692.5 | +476.5 | +13.4 | `nbr_ipred_unf_up_valid` to `ipred_nbr_unf_up_ready` (6 levels) |
| hv_ipred_avc | 79,345 | 8 | 11,127 | +433.9 | +1,135.5 | +996.4 | +659.7 | +433.9 | +13.4 | `nbr_ipred_unf_up_valid` to `ipred_nbr_unf_up_ready` (7 levels) |
| hv_cmd_full | 99,214 | 9 | 16,314 | +565.3 | +565.3 | +837.6 | +1,111.2 | none | +11.3 | `u_fetch.fetch_pic_next[631]` to `u_ctx.ctx_seq[287]` (28 levels) |
| hv_cmd_avc | 98,680 | 9 | 16,197 | +600.4 | +600.4 | +667.2 | +1,119.0 | none | +10.2 | `u_fetch.fetch_pic_next[632]` to `u_ctx.ctx_seq[191]` (27 levels) |
| hv_mif_full | 16,437 | 0 | 2,243 | +405.7 | +1,298.2 | +690.6 | +859.4 | +405.7 | +34.5 | `cmd_mif_drain` to `mif_cli_rd_req_ready[4]` (9 levels) |
| hv_mif_avc | 17,162 | 0 | 2,378 | +407.9 | +1,318.8 | +659.6 | +926.8 | +407.9 | +34.5 | `cmd_mif_drain` to `mif_cli_rd_req_ready[3]` (8 levels) |
| hv_dbf_filt | 287,576 | 2 | 33,975 | +71.0 | +800.0 | +217.5 | +307.0 | +71.0 | +7.2 | `pic_cfg[486]` to `patch_valid` (14 levels) |
| hv_dbf_wr | 56,770 | 0 | 7,523 | +603.8 | +1,315.2 | +756.3 | +603.8 | +646.2 | +39.0 | `part[1]` to `tile_data[114]` (15 levels) |
| hv_dbf_nv12 | 13,062 | 4 | 2,772 | +797.4 | +1,295.1 | +797.4 | +827.4 | none | +7.5 | `pic_cfg[139]` to `chroma_row_base[18]` (14 levels) |
| hv_dbf_out | 24,011 | 0 | 3,270 | +452.0 | +1,519.9 | +959.6 | +929.0 | +452.0 | +44.1 | `tile_valid` to `tile_ready` (7 levels) |
| hv_dbf, its four blocks linked | 381,431 | 6 | 47,509 | +204.0 | +736.0 | +204.0 | +543.8 | +236.4 | | `cmd_pic_cfg[485]` to `u_filt/u_bs.pair_s1[38]` (25 levels) |

Every design meets 425 MHz with no failing endpoint. The in2out path of
hv_dbf_filt starts at `pic_cfg`, which hv_dbf registers, so it carries no
port budget once the blocks are linked. The blocks inside hv_dbf have
+204.0 (u_filt), +430.3 (u_wr), +797.4 (u_nv12) and +1,018.6 ps (u_out)
there.

The row of `hv_mif_full` comes from `make synth_unit UNIT=mif` on the
current RTL, in which `wlast` is gated with the beat valid. The linked
figures below were made with its netlist from before that change (16,250
cells, +452.5 ps). The change leaves `hv_mif_avc` as it was, which a new
run of its report confirmed.

hv_nbr answers MPEG-2 pictures without row scratch and loads the held top
records of MBAFF pairs while they are offered, which moved the load off
the path to `nbr_vld_syn_wr_ready` (+206.8 ps in the run before, +330.9
ps now). hv_cmd has +565.3 and +600.4 ps on the same path through
`u_ctx.ctx_seq` as in the run before (+499.2 and +555.9 ps), which the
MPEG-2 change does not touch.

The rows of `hv_vld_full` and `hv_vld_avc` were measured on the RTL in
which hv_vld holds the MPEG-2 parse path (`g_mpeg2`, left out with
`MPEG2_EN` 0). They come from `make synth_unit UNIT=vld` with
`SYN_CORES=2` and from the report target of `hv_vld_avc` with
`SYN_CORES=1`, run side by side. The whole run on the RTL before gave
hv_vld, then one design for both builds, 296,404 cells, 34 macros and
+91.9 ps, with its worst path from `bsf_vld_win[285]` to
`u_mb.u_inter.syn[449]`. In both new runs the worst path ends in the
JPEG tables of u_mcu, as the worst path of hv_vld_mcu does, and u_mb has
+186.9 ps in the full build and +160.7 ps in the avc build. The
difference to the earlier run comes from the netlists that Yosys makes
of the changed RTL.

The sub-blocks with the smallest margins inside their units are u_mcu
(+131.7), u_res (+145.7), u_mb (+186.9), `g_mpeg2` (+206.5) and u_coef
(+225.6 ps) in `hv_vld_full`, and u_jpeg in hv_itq (+248.5 in the full build,
+231.2 in the avc build), whose worst path is in the column stage of the
IDCT. The hv_mvp_m2 instance of `hv_mvp_full` (`g_mpeg2`) has +819.6 ps.

`hv_itq_avc` and `hv_ipred_avc` were made with `MPEG2_EN` 0, as their
`hv_params.v` records, and their netlists lack the picture setting flops
that the full designs hold (`cfg_mpeg2`, `cfg_q_scale_type` and
`cfg_dc_precision` in hv_itq, `cfg_mpeg2` in hv_ipred). `hv_ipred_avc`
nevertheless has 575 more cells than `hv_ipred_full`. The cause has not
been looked into.

### Blocks inside units

Some blocks are also synthesised on their own with `make synth_unit
UNIT=<block>`, with the 30 % port budgets at their own ports. These runs
were made on the RTL of the unit figures above, one at a time with
`SYN_CORES=2`, and say more about a block than the unit run does, because
the budgets sit at the block's ports.

| Design | Standard cells | Macros | Area | Worst slack | Internal | in2reg | reg2out | in2out | Hold | Worst path |
|---|---|---|---|---|---|---|---|---|---|---|
| hv_vld_jpeg | 57,568 | 0 | 7,984 | +59.8 | +640.7 | +59.8 | +492.0 | +593.3 | +36.2 | `peek_bits[18]` to `u_tbl.u_ac_sym.rd_data[30]` (30 levels) |
| hv_vld_mcu | 67,296 | 6 | 9,904 | +29.3 | +624.2 | +29.3 | +366.7 | +457.5 | +23.7 | `view[303]` to `u_jpeg.u_tbl.u_ac_sym.rd_data[29]` (31 levels) |
| hv_vld_m2 | 25,004 | 6 | 4,184 | +62.9 | +640.0 | +62.9 | +624.7 | +74.1 | +32.0 | `view_valid` to `slice_num[12]` (28 levels) |
| hv_mvp_m2 | 9,407 | 0 | 1,197 | +489.1 | +1,040.8 | +960.6 | +489.1 | +663.4 | +42.1 | `cmd_index` to `fetch[8]` (19 levels) |
| hv_itq_idct | 34,722 | 0 | 4,545 | +257.4 | +257.4 | +1,120.2 | +1,019.7 | +582.5 | +48.3 | `u_tp.col_data[19]` to `u_col.odd_s1[126]` (38 levels) |
| hv_itq_mq | 36,082 | 0 | 4,716 | +642.1 | +958.1 | +981.9 | +1,020.2 | +642.1 | +49.3 | `clear` to `in_ready` (2 levels) |

The worst paths of hv_vld_jpeg, hv_vld_mcu and hv_vld_m2 start at the
bitstream view and carry its 706 ps input budget. Inside hv_vld the view
is a register of `u_bits`, and the paths that end in `u_mcu` have
+131.7 ps and those that end in `g_mpeg2` +206.5 ps in the run of
`hv_vld_full` above.

### Whole design

The parameter check passed in both builds, and the avc build linked
`hv_vld_avc`, `hv_cmd_avc`, `hv_mif_avc`, `hv_mvp_avc`, `hv_itq_avc` and
`hv_ipred_avc`. When `hv_sta_linked.tcl` was run by hand on an earlier
avc top netlist with the full-build netlists of hv_itq and hv_ipred in
place of the avc ones, it stopped with a message on `MPEG2_EN` for both
instances.

| Item | hv_top_full | hv_top_avc |
|---|---|---|
| Standard cells | 1,773,402 | 1,741,729 |
| Macros | 104 | 98 |
| Area | 247,756 | 242,857 |
| Worst setup slack | +206.4 | +161.9 |
| Total negative slack | 0.0 | 0.0 |
| Failing endpoints | 0 | 0 |
| Internal, in2reg, reg2out, in2out | +206.4, +1,187.8, +1,111.2, none | +161.9, +1,190.9, +1,104.3, none |
| Worst path | `u_vld/u_bits.offset[4]` to `u_vld/g_mpeg2.u_m2.slice_num[16]` (38 levels) | `u_vld/u_bits.offset[5]` to `u_bsf/u_scan.live_pos[30]` (34 levels) |
| Linked timing | 4 min 11 s wall, 6.8 GB | 4 min 0 s wall, 6.7 GB |

The worst slack of the paths that end in each unit:

| Unit | hv_top_full | hv_top_avc |
|---|---|---|
| u_cmd | +565.2 | +600.4 |
| u_mif | +1,203.4 | +1,224.8 |
| u_bsf | +263.6 | +161.9 |
| u_vld | +206.4 | +210.0 |
| u_itq | +248.5 | +231.2 |
| u_ipred | +934.7 | +933.7 |
| u_dbf | +727.6 | +731.8 |
| u_nbr | +504.1 | +579.4 |
| u_mvp | +747.1 | +693.7 |
| u_mcf | +653.1 | +653.1 |
| u_interp | +914.7 | +914.7 |

The 40 worst paths that leave a unit fall into these groups:

| Start points | End points | Slack, hv_top_full | Paths | Slack, hv_top_avc | Paths |
|---|---|---|---|---|---|
| `u_vld/u_bits.offset` | `u_bsf/u_scan.live_pos` | +263.6 to +375.1 | 4 | +161.9 to +342.0 | 6 |
| `u_vld/u_bits.offset` | `u_bsf/u_unstuff.beat_addr` | +293.4 to +368.9 | 4 | +191.7 to +348.5 | 6 |
| `u_vld/u_bits.offset` | `u_bsf/u_scan.scan_end`, `u_bsf/u_window.tail_near` | +326.7 to +377.7 | 2 | +286.4 to +338.3 | 3 |
| `u_bsf/u_window.bits` | `u_vld/u_mcu.u_jpeg.u_tbl.u_ac_sym.rd_data` | +278.2 to +291.6 | 20 | +278.8 to +286.8 | 20 |
| `u_nbr/u_syn.b_done` | `u_vld/u_ctx.above_cb_tc`, `above_cr_tc`, `u_vld/u_slice.concealed` | +365.8 to +365.9 | 10 | +271.2 to +356.0 | 5 |

The bitstream loop leaves hv_vld on `vld_bsf_search_valid`, and
`hv_port_delays.sdc` has no override for that port, so both unit runs
time it with the 706 ps budget. The window overrides did not match the
linked design of the earlier run either (104.2 ps measured at the input
`bsf_vld_win` of hv_vld against the override of 260.5, 1,791.1 ps beyond
the output of hv_bsf against 1,753), and the path from hv_nbr reached
`nbr_vld_syn_wr_ready` 1,238.5 ps after the clock against the 706 ps
budget of the hv_vld run. These arrival times were not measured again
on the current RTL. The linked figures time these paths whole and are
the ones that count. The slack of the bitstream loop moved from +19.6 to
+263.6 ps in the full build between the two runs although hv_bsf and the
offset logic of hv_vld did not change, so that figure varies with the
netlist that Yosys makes of hv_vld.

## Layout

`make pnr` lays out the design unit by unit with the stock ORFS flow,
from floorplan to the final report, and then runs the two gate-level
checks on the netlist of `make synth`. Every design that `make synth`
synthesises on its own (`SYN_DESIGNS`, the blocks of hv_dbf in place of
hv_dbf) is placed and routed whole, from the netlist of its synthesis
run, with `syn/config.mk` and `syn/constraint.sdc` as they are. The whole
block has about 1.77 million cells, far past the 40,000 cells up to which
it would be laid out in one piece, so no layout of `hv_top` is made, and
the cells that `hv_top` and `hv_dbf` hold between their units are not
laid out.

The detailed router sets the memory of a layout, which `make pnr` takes
as 3 GB and 0.25 GB for every thousand cells of the netlist, above the
peaks of 5.1 to 8.0 GB measured on 13,062 to 24,011 cells. A first pass runs the designs that fit in an even share
of the memory (`PNR_MEMORY_GB` / `PNR_JOBS`) side by side, and a second
pass runs the rest one at a time. A design that needs more memory than
`PNR_MEMORY_GB` is not started and fails with a message that gives its
cell count.

`syn/hv_pnr_report.tcl` loads the final database with the parasitics that
the final stage extracted, propagates the clocks and writes
`hv_pnr.txt` to the reports folder of the design:

* standard cell count and area, macro count and area, core area and
  utilization;
* signal nets with two or more pins and how many of them carry no
  routed wire, with the first ten by name;
* the violations in the detailed router's final report
  (`5_route_drc.rpt`);
* the worst setup and hold slack at WC and at BC, with total negative
  slack, failing endpoints, start point and end point.

`syn/hv_pnr_check.py` prints the table and fails when a report is
missing, a line cannot be parsed or is absent, a net is unrouted, the
router left a violation, or any setup or hold slack is negative at
either corner.

| Target | Action |
|---|---|
| `pnr` | both passes of `pnr_layouts`, `pnr_check`, `gl_reset` and `gl_test`; every step runs and any failure fails the target |
| `pnr_layouts` | the layout and report of every design in `PNR_DESIGNS` |
| `pnr_check` | the check of the layout reports |

| Variable | Default | Meaning |
|---|---|---|
| `PNR_DESIGNS` | `SYN_DESIGNS` | designs laid out |
| `PNR_JOBS` | 2 | layouts side by side in the first pass |
| `PNR_CORES` | 2 | threads of each layout |
| `PNR_MEMORY_GB` | the machine's memory | memory that the layouts may use |

### Layout results

The layouts below ran with `PNR_CORES` 2, started outside `make pnr`
with the same ORFS calls as its rule, three or four side by side on a
machine shared with `make synth` and the gate-level runs, and their
reports were then written and checked by the rules of `make pnr`
(`make pnr_check`). hv_mif_full and hv_mif_avc were laid out on the
current RTL, hv_bsf, hv_dbf_nv12 and hv_dbf_out on the RTL before the
gate on `wlast` in hv_mif, which they do not contain. Slack is in ps at
the 2353 ps period, with propagated clocks and the extracted
parasitics, and area is in µm² of standard cells and macros together.

| Design | Cells | Macros | Area | Utilization | Unrouted nets | Router violations | Setup WC | Setup BC | Hold WC | Hold BC | Wall, min | Peak, GB |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| hv_bsf | 21,394 | 2 | 3,209 | 0.424 | 0 | 0 | +225.2 | +1,022.7 | +82.2 | +24.6 | 108 | 6.87 |
| hv_mif_full | 20,292 | 0 | 2,647 | 0.475 | 0 | 0 | +324.7 | +666.1 | +30.7 | +20.4 | 71 | 6.37 |
| hv_mif_avc | 20,928 | 0 | 2,778 | 0.470 | 0 | 0 | +345.3 | +667.5 | +50.1 | +30.3 | 70 | 6.92 |
| hv_dbf_nv12 | 14,018 | 4 | 2,901 | 0.421 | 0 | 0 | +605.1 | +1,144.2 | +48.0 | +8.4 | 63 | 5.10 |
| hv_dbf_out | 23,930 | 0 | 3,409 | 0.418 | 0 | 0 | +393.9 | +732.7 | +56.6 | +35.2 | 107 | 7.96 |

The cell counts include the buffers that placement and the repairs
insert. Wall time is the sum of the stage logs from floorplan to the
final report, and the peak is that of the largest stage, always the
detailed route. The worst setup path at WC of every design starts or
ends at a port and so carries the 706 ps budget there.
The hold repair after clock tree synthesis found 706, 1,385, 1,370, 660
and 3,950 failing endpoints in the five designs in the order of the
table and inserted 330, 1,957, 1,770, 895 and 552 hold buffers.

hv_dbf_wr (56,770 cells, 16,759 port bits) was started in the same way.
Its ports did not fit on the edge of the die on M4 and M5, which is why
it takes pins on M6 and M7 as well. Placement then passed, and clock
tree synthesis stopped with an error: 9,211 endpoints failed hold at
the fast corner, the worst being the removal check of an asynchronous
reset pin at -312.1 ps, and the repair inserted 13,786 hold buffers
(+16.4 % area) before it reached the resizer's limit on buffers, with
the worst hold slack at -244.8 ps. The setup repair of the same stage
left one endpoint at -10.8 ps (`tile_data[64]`). No later stage was run.
The other fourteen designs were not started, because their routes need
more memory than the machine has (see the known issues of the README).

## Gate-level reset check

`make gl_reset` simulates the synthesized netlist of `hv_top` in Icarus
Verilog and checks that the block leaves reset with every control output
known. The netlist of a build is the one that `syn_link_<build>` links,
that is the top netlist of the build with the unit netlists that
`syn_netlists` lists for it, so the target runs after `make synth` and
reads the results under `SYN_BUILD`. The ASAP7 cell models are read from
`$(FLOW_HOME)/platforms/asap7/verilog/stdcell` and the macro models from
`rtl/common/asap7`. No storage element is initialised, so every flop and
every macro word starts at x.

| Target | Action |
|---|---|
| `gl_reset` | the check of every build in `GL_RESET_BUILDS`, one after the other |
| `gl_reset_<build>` | the check of one build |

| Variable | Default | Meaning |
|---|---|---|
| `GL_RESET_DIR` | build/gl_reset | build folder, with one folder per build |
| `GL_RESET_BUILDS` | `SYN_TOP_BUILDS` | builds that `gl_reset` checks |
| `GL_VMEM_KB` | 9000000 | virtual memory limit of `iverilog` and `vvp`, in kB |

### Netlist preparation

Icarus needs about 10 kB per module instance while it elaborates, which
puts 1.8 million cell instances beyond one process.
`syn/hv_gl_join.py` therefore joins the netlists into one file with no
cell left as a module instance. Each combinational cell becomes one
user-defined primitive per output, whose table is computed from the gate
primitives of the cell's model for every input at 0, 1 and x. Each flop
is replaced by the primitives of its model under names of its own. Both
give the same values as the models, x included, because Icarus ignores the
timing sections of the models and a primitive reads z as x, as the gates
do. The parameter overrides on the unit instances are dropped, because a
unit netlist has no parameters. They are compared with the parameters of
each unit netlist when the design is linked for timing.

### Stimulus

The clock period is 10 ns. `rst_n` falls 1 ns after the start, before the
first rising edge of `clk`, is held low for 8 rising edges and rises on a
falling edge, so the logic leaves reset on the second rising edge after
that. The inputs change only on falling edges. While idle, `psel`,
`penable`, `pwrite`, `bvalid` and `rvalid` are low, `awready`, `wready`
and `arready` are high, and every data input is 0. After 32 idle cycles
out of reset the testbench makes the APB reads below, one after the
other, and ends with 32 more idle cycles.

| Offset | Register | Expected `prdata` | Expected `pslverr` |
|---|---|---|---|
| 0x0000 | ID | 0x48564443 | 0 |
| 0x000C | STATUS | 0 | 0 |
| 0x0010 | IRQ_STATUS | 0 | 0 |
| 0x0014 | IRQ_ENABLE | 0 | 0 |
| 0x0118 | S_HEAD of stream 0 | 0 | 0 |
| 0x04D8 | S_HEAD of stream 15 | 0 | 0 |
| 0x0018 | not mapped | 0 | 1 |

### Checks

The control outputs are checked 1 ns after `rst_n` falls, and then on
every falling edge and 1 ns before every rising edge to the end of the
run, in reset as well as out of it. The control outputs are those that
the interconnect samples in every cycle, which are the AXI valid and
ready outputs and `irq`, together with `pready`, `pslverr` and `wlast`,
whose x would spread into the transfer and beat counting of the slave
side. Each must be 0 or 1, and some must also have the value that the
interface document gives.

| Output | Value in reset | Value out of reset |
|---|---|---|
| `pready` | 0 | known |
| `pslverr` | known | known |
| `awvalid`, `wvalid`, `arvalid` | 0 | 0 |
| `wlast` | known | known |
| `bready`, `rready` | known | 1 |
| `irq` | 0 | 0 |

The data outputs (`prdata`, the AW and AR payloads, `wdata` and `wstrb`)
carry meaning only while their valid or `pready` is high, and are
checked only then. `prdata` and `pslverr` must be known in the cycle
that completes each read and equal the values in the table above. A read
must complete within 16 cycles of its access phase. An AXI valid that
rises requires its payload to be known.

Every failure is printed with the output, its value, the number of rising
edges so far and the simulation time, and the testbench then ends with
`$fatal`. The target fails when a netlist is missing, when `iverilog`
reports an error or a warning (a port width that differs from the
testbench among them), when `vvp` exits with an error or is stopped, or
when the log holds no PASS line.

The macro models of `rtl/common/asap7` take an unknown enable or address
as no access, so the check cannot see an unknown that reaches a macro's
control pins. Their outputs stay x until the first read.

### Reset check results

The checks ran on the netlists of one `make synth` run, with `hv_mif_full`
synthesised again after `wlast` was gated with the beat valid. Before that
change, `wlast` of the full build was x at every sample, because it came
straight from the storage of the W beat FIFO, which has no reset.

| Item | hv_top_full | hv_top_avc |
|---|---|---|
| Cells in the joined netlist | 1,773,589 in 16 netlists | 1,741,729 in 16 netlists |
| `iverilog` | 25 min 12 s wall, 6.2 GB | 19 min 40 s wall, 6.1 GB |
| `vvp` | 1 min 29 s wall, 1.7 GB | 1 min 6 s wall, 1.7 GB |
| Cycles, samples, reads | 114, 228, 7 | 114, 228, 7 |
| Result | PASS | PASS |

## Gate-level test

`make gl_test` runs one top-level case on the synthesised netlist of the
full build, with the harness of `test_top` and its pass criterion. It
reads the netlists that `make synth` leaves in `SYN_BUILD`, the top
netlist and every unit netlist that `syn_netlists` lists for the build,
and never starts synthesis itself. The target fails when a netlist is
missing, when a parameter check or a build step fails, when the
simulator crashes or runs past the time limit of `run_top.sh`, and when
the log of the case has no `RESULT PASS` line.

The netlists are prepared in four steps, all in `build/gl_test`:

1. Yosys reads the Liberty files of the slow corner that the flow uses
   and writes a functional model of every standard cell (`cells.il`,
   `cells.v`). The fakeram7 and fakeregfile macros stay black boxes and
   are simulated with the models in `rtl/common/asap7`. A cell without
   a function in its Liberty file, such as a clock gate, gets no model,
   so a netlist that uses one does not build. Before the models are
   used, `syn/hv_gl_cells_tb.sv` simulates the two flops that synthesis
   uses, `DFFHQx4` and `DFFASRHQNx1`, the asynchronous set and reset of
   the second one included.
2. `syn/hv_gl_flatten.py` checks every black box of the top netlist and
   of hv_dbf against the parameters that its unit netlist was made with
   (`hv_params.v`), as the linked timing does, removes the parameter
   lists and has Yosys flatten the cell models into each netlist, one
   netlist at a time.
3. Verilator compiles each unit instance of `hv_top` into a library of
   its own (`--lib-create`), hv_dbf together with its four blocks.
   Verilator took about 12 kB per cell in these runs, so one run over
   the whole design would need about 20 GB.
4. Verilator compiles the top netlist, the libraries and the C++
   harness into `build/gl_test/<build>/obj/hv_sim`, and
   `dv/tests/run_top.sh` runs the case on it as on an RTL simulator,
   with its log in `build/gl_test/<build>/logs`.

| Target | Action |
|---|---|
| `gl_test` | the four steps, `make clips`, then the case `GL_TEST_CASE` |

| Variable | Default | Meaning |
|---|---|---|
| `GL_TEST_BUILD` | full | build whose netlists are simulated |
| `GL_TEST_CASE` | clip_i48_q26 | case of `dv/tests/top_tests.txt` that is run |
| `GL_TEST_JOBS` | 2 | compile jobs of each library and of the simulator |
| `SYN_BUILD` | build/syn | ORFS work folder that holds the netlists |

`clip_i48_q26` decodes three 48x48 High profile intra pictures from
libx264 in 5,410 cycles, and each output picture is compared with the
reference model and with ffmpeg. Its data passes through hv_cmd,
hv_mif, hv_bsf, hv_vld, hv_itq, hv_ipred, hv_nbr and hv_dbf, loop
filter included, so it covers the H.264 intra path from the descriptor
read to the picture write. The shorter JPEG cases use neither intra
prediction nor the loop filter.

The checkers of `rtl/hv_chk.f` bind to signals inside the units, which a
netlist no longer has, and the SystemVerilog monitors at the hv_itq and
hv_dbf boundaries bind into units that are compiled libraries here. Both
are left out of the gate-level simulator. The harness is compiled with
`HV_TB_NO_MONITORS`, which stops it from expecting their records, and
the case is judged at the ports of `hv_top`: the output pictures, the
completion status of every picture, the interrupt and the AXI and APB
protocol checks.

The figures below were measured on the netlists of one `make synth`
run, with every step started alone and `GL_TEST_JOBS` at 2. The
libraries were built with the commands of the make rules as the netlists
of that run appeared, and `make gl_test` then found them up to date. It
has not been run from an empty build folder. After `hv_mif_full` was
synthesised again with the gated `wlast`, `make gl_test` rebuilt its
library and the case passed again. Memory is
the largest resident size of a step and its compile jobs together.

| Step, full build | Time | Peak memory |
|---|---|---|
| Flattening of 16 netlists (1,773,402 cells, 104 macros) | 12 min | 4.0 GB (hv_vld_full) |
| Compile of the 11 libraries | 64 min | 4.4 GB (hv_dbf) |
| Compile of the simulator | 1 min | 0.9 GB |
| Run of `clip_i48_q26` | 36 s | 0.1 GB |

The largest libraries take 15 min (hv_vld, 320,221 cells) and 13 min
(hv_dbf, 381,431 cells). The gate-level run takes the same 5,410 cycles
as the RTL run, and each picture takes as many cycles as in the RTL
run.
