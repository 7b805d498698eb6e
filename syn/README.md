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
| hv_cmd | `AVC_BUILD` | `hv_cmd_full`, `hv_cmd_avc` |
| hv_mif | `AXI_DW` (128 or 64) | `hv_mif_full`, `hv_mif_avc` |
| hv_mvp | `MPEG2_EN` | `hv_mvp_full`, `hv_mvp_avc` |
| hv_itq | `MPEG2_EN` | `hv_itq_full`, `hv_itq_avc` |
| hv_ipred | `INTER_EN` (1 in both builds), `MPEG2_EN` | `hv_ipred_full`, `hv_ipred_avc` |

`MPEG2_EN` is 0 in the avc build. hv_bsf, hv_vld, hv_mcf, hv_nbr,
hv_interp and hv_dbf take no parameters from `hv_top`, and no unit passes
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
is in µm² of standard cells and macros together. The figures move with
the RTL. They were measured on the RTL of commit `df2ea21` with this flow,
except where a paragraph names a later unit run.

### Run time and memory

The first `make -j6 synth` on this RTL did not complete within the
time it was given. The machine was shared with other synthesis runs
and simulator builds (a load of 20 to 45 on 8 cores and
at times less than 1 GB of free memory), and the kernel stopped two flat
runs of hv_dbf for want of memory at about 4.7 GB each, which led to the
split of hv_dbf described above. Most unit runs took 5 to 25 times their
CPU time in wall time, and the liberty mapping by ABC took most of the
CPU time of every unit. The peak resident memory of all the runs of the
flow together, sampled every 20 s, was 10.4 GB with the flat hv_dbf run
and 8.5 GB after the split, when hv_dbf_filt alone held 3.1 GB before
its mapping. The table gives the CPU time of the ORFS
synthesis steps of each unit run that completed, which is what sets the
run time on a machine of its own.

| Design | CPU time, min | Peak memory, GB |
|---|---|---|
| hv_bsf | 2.2 | 0.4 |
| hv_vld | 31.5 | 1.2 |
| hv_itq | 5.9 | 0.5 |
| hv_ipred | 5.1 | 0.5 |
| hv_mvp | 7.3 | 0.7 |
| hv_cmd_full | 8.0 | 0.7 |
| hv_cmd_avc | 8.2 | 0.7 |
| hv_mif_full | 1.5 | 0.4 |
| hv_mif_avc | 1.6 | 0.4 |
| hv_dbf_nv12 | 0.9 | 0.3 |
| hv_dbf_out | 1.1 | 0.4 |

hv_mcf, hv_nbr and hv_interp were still in the liberty mapping, and
hv_dbf_filt before it, when this was written, after CPU times of about
23, 9, 9 and 16 min, so neither the sum of the
CPU times nor the wall time of a whole `make synth` is known yet.

### Units

Measured with `make syn_units`, which runs the same unit runs as
`synth`. The internal column covers register and macro to register and
macro paths, and the worst path is the worst one over all classes. Port
paths carry the 30 % budgets at both ends, because every unit was timed
before the port delay overrides were added.

| Unit | Standard cells | Macros | Area | Worst slack | Internal | in2reg | reg2out | in2out | Failing endpoints | Worst path |
|---|---|---|---|---|---|---|---|---|---|---|
| hv_bsf | 21,382 | 2 | 2,999 | 274.0 | 465.6 | 274.0 | 357.6 | none | 0 | `vld_bsf_consume_bits[0]` to `u_window.bits_left[33]$_DFF_PN0_/D` (26 levels) |
| hv_vld | 250,031 | 28 | 36,060 | -606.7 | 395.1 | -208.0 | -33.7 | -606.7 | 2376 | `bsf_vld_view[316]` to `vld_bsf_consume_bits[0]` (28 levels) |
| hv_itq | 72,223 | 12 | 10,518 | 501.4 | 501.4 | 957.7 | 966.0 | none | 0 | `u_deq.level_s3[3][8]$_DFFE_PP_/Q` to `u_deq.product_s4[0][119]$_DFFE_PP_/D` (35 levels) |
| hv_ipred | 79,100 | 3 | 10,947 | 403.5 | 1055.1 | 1028.7 | 712.5 | 403.5 | 0 | `nbr_ipred_unf_up_valid` to `ipred_nbr_unf_up_ready` (7 levels) |
| hv_mvp | 108,961 | 5 | 16,377 | 371.4 | 688.6 | 933.9 | 973.7 | 371.4 | 0 | `vld_mvp_mb[1251]` to `mvp_vld_mb_ready` (10 levels) |
| hv_cmd_full | 105,181 | 5 | 16,052 | 815.3 | 815.3 | 827.5 | 1170.4 | none | 0 | `u_fetch.fetch_pic_next[482]$_DFFE_PN0P_/QN` to `u_ctx.ctx_seq[127]$_DFFE_PN0P_/D` (21 levels) |
| hv_cmd_avc | 104,844 | 5 | 16,019 | 615.6 | 615.6 | 846.3 | 1171.0 | none | 0 | `u_fetch.fetch_pic_next[482]$_DFFE_PN0P_/QN` to `u_ctx.ctx_seq[287]$_DFFE_PN0P_/D` (25 levels) |
| hv_mif_full | 16,250 | 0 | 2,218 | 452.5 | 1327.7 | 695.8 | 817.4 | 452.5 | 0 | `cmd_mif_drain` to `mif_cli_rd_req_ready[3]` (7 levels) |
| hv_mif_avc | 17,162 | 0 | 2,378 | 407.9 | 1318.8 | 659.6 | 926.8 | 407.9 | 0 | `cmd_mif_drain` to `mif_cli_rd_req_ready[3]` (8 levels) |
| hv_dbf_nv12 | 12,311 | 4 | 2,690 | 806.1 | 1358.5 | 806.1 | 891.4 | none | 0 | `pic_cfg[0]` to `chroma_bottom[11]$_DFFE_PP_/D` (14 levels) |
| hv_dbf_out | 24,011 | 0 | 3,270 | 452.0 | 1519.9 | 959.6 | 929.0 | 452.0 | 0 | `tile_valid` to `tile_ready` (7 levels) |

hv_cmd and hv_mif have one row per build. Of the unit runs that
completed only hv_vld fails. Its worst path is the bitstream window loop
from `bsf_vld_view` to `vld_bsf_consume_bits` under both budgets, and
its in2reg (-208.0 ps) and reg2out (-33.7 ps) classes fail as well. The
worst paths of hv_ipred, hv_mif and
hv_dbf_out are valid-to-ready port paths that carry both budgets.

The two hv_vld rows above and below were measured before the bitstream
window was rebuilt. With hv_bsf holding a registered window of four
32-bit words and hv_vld keeping the bit offset into it,
`make synth_unit UNIT=vld` gives 256,761 cells, 28 macros and
-306.1 ps under the 30 % port budgets (internal +201.9, in2reg -306.1,
reg2out +295.7, in2out -184.8), and `make synth_unit UNIT=bsf` gives
+252.7 ps. The loop from the offset register back to itself has
+268.2 ps inside hv_vld. With the window's measured input delay of
260.5 ps the worst path of hv_vld is -224.5 ps, from `cmd_pic_cfg[360]`
to the entry store of `u_out`, off the loop. The port delays of the loop
in `hv_port_delays.sdc` come from these two runs.

The entry store of `u_out` was then rebuilt as four groups of seven
macros, each with its own registered copies of the enables and
addresses, so every enable and address net of a macro reaches seven
macro pins and `push_valid` ends in flops. `make synth_unit
UNIT=vld_out` gives 2,737 cells, 28 macros and +410.7 ps (in2out,
`itq_vld_coef_ready` to `bank_release[0]`), with +1,221.2 ps on the
paths into the macro groups. The neighbour tests of `u_slice` are
registered, which removes the address arithmetic from the paths into
`u_ctx`. hv_vld as a whole has not been synthesised with both changes.

### Whole design

The linked timing of `hv_top_full` and `hv_top_avc` needs the netlists
of hv_mcf, hv_nbr, hv_interp and hv_dbf_filt, whose runs had not
completed, so there is no whole-design figure yet. Once hv_vld had
completed, `hv_sta_linked.tcl` linked the netlists of hv_bsf and hv_vld
under the top netlist of the full build, with the other units as empty
black boxes, which times every path that runs through these two units
and the top alone. The report check fails on that report, as it must,
with nine unlinked units named.

| Item | Figure |
|---|---|
| cells, macros | 271,434 and 30 (u_bsf 21,384, u_vld 250,059) |
| worst setup slack | -491.8 ps, 53 levels, 36 failing end points, total -8,703.3 ps |
| worst path | `u_bsf/u_window.window[95]` to `u_bsf/u_scan.head_bits[32]`, through u_vld |

The worst paths are all on the bitstream window loop, from the window
registers of hv_bsf through the decoders of hv_vld to
`vld_bsf_consume_bits` and back into hv_bsf, with no register between.

| Start point | End point | Slack |
|---|---|---|
| `u_bsf/u_window.window[95]` | `u_bsf/u_scan.head_bits[32]` | -491.8 |
| `u_bsf/u_window.window[95]` | `u_bsf/u_window.bits_left[33]` | -490.9 |
| `u_bsf/u_window.window[95]` | `u_bsf/u_scan.head_bits[33]` | -463.1 |
| `u_bsf/u_window.window[95]` | `u_bsf/u_window.overrun` | -445.0 |
| `u_bsf/u_window.window[95]` | `u_bsf/u_window.bits_left[32]` | -444.8 |

The loop gave port delays on the old window ports for the unit runs of
hv_bsf and hv_vld. The window was then rebuilt as four registered words
with the bit offset kept in hv_vld, and `syn/hv_port_delays.sdc` now
holds the delays of the new ports (`bsf_vld_win`, `vld_bsf_offset`)
measured on the unit netlists of that RTL. The unit reports in the tables
above were timed before any override was added.

On the RTL of `df2ea21` the loop therefore failed 425 MHz by 491.8 ps
with the real logic on both sides. On the rebuilt window the loop closes
inside hv_vld (+268.2 ps from the offset register back to itself), but
no linked run has timed it yet.

The last `make synth` that completed for the whole design was a flat
run on the RTL before the inter units were wired into `hv_top` (570,735
cells, 154.8 ps in the full build), so it does not describe the current
design.

### Unit runs on the changed RTL

These units changed after `df2ea21` and were measured with
`make synth_unit UNIT=<unit>` on the RTL of their change, before the
changes were merged, under the 30 % port budgets.

| Unit | Change | Worst slack, ps | Cells |
|---|---|---|---|
| hv_bsf | word window | +252.7 | 19,490 |
| hv_vld | word window and consumer offset | -306.1 | 256,761 |
| hv_vld_out | grouped entry store | +410.7 | 2,737 |
| hv_cabac | MBAFF skip and refIdxZeroFlagN rules | +236.0 | 76,878 |
| hv_mcf | invalidate strobe, unassigned buffers | +396.3 | 165,554 |
| hv_nbr | pair records in the row scratch | +389.3 | 223,722 |
| hv_cmd | MBAFF descriptors, 832 W row scratch | +651.2 | |
| hv_mvp | MBAFF and mixed P/B co-located records | +336.0 | 138,747 |
| hv_mvp | whole DPB index in the loop filter record | +146.8 | 138,196 |
| hv_interp | MPEG half-sample paths | +871.2 | 152,427 |
| hv_itq_idct | new | +257.4 | 34,722 |
| hv_itq_mq | new | +642.1 | 36,082 |
| hv_vld_jpeg | new | +35.3 | 57,068 |
| hv_interp | row fields of `pred_cmd_t`, not read | +962.6 | 153,539 |
| hv_mvp_m2 | new, not yet instantiated by hv_mvp | +519.4 | 9,296 |
| hv_itq | MPEG-2 blocks in the 8x8 path | +248.5 | 149,520 |
| hv_ipred | MPEG-2 reconstruction, two residual memories | +476.5 | 78,770 |
| hv_vld_m2 | new | +62.9 | 25,004 |
| hv_interp | field rows of MPEG-2 frame pictures placed | +914.7 | 152,909 |
| hv_mvp_full | hv_mvp_m2 inside, per-build runs of hv_mvp | +296.8 | 147,946 |
| hv_mvp_avc | without hv_mvp_m2 (`MPEG2_EN` 0) | +322.5 | 138,696 |
| hv_cmd | JPEG descriptors and tables, MCU grid | +727.4 | 98,855 |
| hv_nbr | JPEG pictures answer every upper-row request unavailable | +221.5 | 238,277 |
| hv_mvp | no concealment copy in JPEG pictures | +294.7 | 138,591 |
| hv_dbf_nv12 | JPEG chroma rows of every sampling | +797.4 | 13,062 |
| hv_dbf_wr | JPEG raster output at its own sampling | +564.2 | 56,090 |
| hv_vld | picture size and controls sampled at `cmd_pic_start` | +77.5 | 297,840 |

The worst path of the last two hv_mvp runs is `cmd_mvp_poc` to
`cfg_field_poc`, which the changes between the hv_mvp runs did not
touch. hv_mvp now runs once per build, because `MPEG2_EN` follows the
build, and the hv_mvp_m2 instance (`g_mpeg2`) has +724.9 ps in the
`hv_mvp_full` run. The `hv_mvp_avc` design of `make syn_units`, run on
its own, leaves the instance out and gives +322.5 ps (138,696 cells) on
the same path.

### Bottom-up run of the whole design

`make synth SYN_JOBS=4` ran on the RTL of commit 5680d68 (JPEG parse and
residual paths merged, before the JPEG descriptors, writer and MPEG-2
units) on a machine shared with other builds, simulations and synthesis runs,
at a load average of 15 to 25 for most of the run. It took 3 h 20 min
45 s wall, and its largest process (hv_dbf_filt, whose liberty mapping
by ABC alone ran for more than an hour) peaked at 4.7 GB. The memory in
use on the whole machine, the other runs included, peaked at 19.2 GB. The
90-minute goal is therefore not shown. The unit figures of that run, at
the slow corner with the 30 % port budgets:

| Design | Worst slack, ps | Internal | In to reg | Reg to out | In to out | Hold, ps |
|---|---|---|---|---|---|---|
| hv_bsf | +112.1 | +604.4 | +191.2 | +112.1 | | +7.2 |
| hv_vld | -223.1 | +232.1 | -2.9 | +201.0 | -223.1 | -2.3 |
| hv_mcf | +443.1 | +687.5 | +443.1 | +484.1 | +613.6 | +19.3 |
| hv_nbr | +273.9 | +641.2 | +316.7 | +273.9 | | -2.0 |
| hv_interp | +871.2 | +871.2 | +1,070.0 | +1,112.6 | | +48.1 |
| hv_mvp | +249.4 | +722.6 | +249.4 | +887.3 | +407.1 | -1.9 |
| hv_ipred | +373.5 | +1,030.4 | +998.5 | +616.2 | +373.5 | +4.7 |
| hv_itq | +269.6 | +269.6 | +978.8 | +966.0 | | +13.4 |
| hv_cmd_full / hv_cmd_avc | +761.0 / +726.8 | | | | | +10.6 / +11.3 |
| hv_mif_full / hv_mif_avc | +452.5 / +407.9 | | | | | +36.4 / +34.5 |
| hv_dbf_filt | -170.5 | +782.3 | +184.1 | +290.2 | -170.5 | +7.2 |
| hv_dbf_wr | -23.2 | +1,320.0 | +686.7 | +593.6 | -23.2 | +42.9 |
| hv_dbf_nv12 | +793.6 | +1,354.9 | +793.6 | +936.0 | | +7.5 |
| hv_dbf_out | +452.0 | +1,519.9 | +959.6 | +929.0 | +452.0 | +44.1 |
| hv_dbf, its four blocks linked | +161.6, no failing endpoint | | | | | |

The two in-to-out paths of the hv_dbf blocks start at `pic_cfg`, which
hv_dbf registers, so they carry no port budget once the blocks are
linked, and hv_dbf as a whole meets 425 MHz (`hv_sta_linked.txt` of
hv_dbf). The negative hold figures are paths from a flop straight into a
macro input before any clock tree or hold repair. Both failing paths of
hv_vld started at `cmd_pic_cfg` (to `vld_cmd_slot_free_valid` and into
`u_mb`). The picture size and controls are now sampled into flops at
`cmd_pic_start`, and `make synth_unit UNIT=vld` on the current RTL gives
+77.5 ps with no failing endpoint (in to reg +77.5, internal +163.4, reg
to out +366.5, in to out +462.0, hold -2.3), 297,840 cells, in 49 min
wall with three threads.

The linked timing of `hv_top` stopped at once in that run, because
OpenSTA could not read the parameter values on the black boxes of the
hv_dbf netlist. `hv_sta_linked.tcl` now strips them from every netlist it
reads, as it did for the top netlist. A second `make synth SYN_JOBS=2`
on the same netlists then ran the linked timing of both builds side by
side in 13 min 44 s wall, 6.7 GB each, and its report check passed:

| Design | Cells | Worst slack, ps | Failing endpoints |
|---|---|---|---|
| hv_top_full | 1,728,066 | +173.0 | 0 |
| hv_top_avc | 1,728,927 | +173.0 | 0 |

The worst path of both builds runs from the offset register of hv_vld
(`u_bits.offset`) into the marker search of hv_bsf (`u_scan.live_pos`),
37 levels. The unit slacks inside the full build are hv_cmd +761.0,
hv_mif +1,203.4, hv_bsf +173.0, hv_vld +232.1, hv_itq +269.6, hv_ipred
+831.7, hv_dbf +696.7, hv_nbr +551.6, hv_mvp +637.6, hv_mcf +687.5 and
hv_interp +871.2 ps. The `hv_top_avc` row does not describe the avc
build. hv_mvp, hv_itq and hv_ipred ran once in that run, with the module
default `MPEG2_EN` 1, and the linked timing did not compare parameters,
so the avc top was linked with the full configuration of these three
units.
