# design selection, HV_UNIT is a unit folder under rtl/ or "top"
HV_UNIT ?= itq
HV_TOP_BUILD ?= full
HV_SYN_DIR := $(patsubst %/,%,$(dir $(DESIGN_CONFIG)))
HV_ROOT := $(abspath $(HV_SYN_DIR)/..)

export PLATFORM = asap7

# unit parameters that hv_top sets from the build
HV_AVC_BUILD := $(if $(shell grep -sx -- '-GAVC_BUILD=1' $(HV_ROOT)/rtl/hv_$(HV_TOP_BUILD).f),1,0)
HV_BUILD_PARAMS_cmd = AVC_BUILD $(HV_AVC_BUILD)
HV_BUILD_PARAMS_mif = AXI_DW $(if $(filter 1,$(HV_AVC_BUILD)),64,128)
HV_BUILD_PARAMS_vld = MPEG2_EN $(if $(filter 1,$(HV_AVC_BUILD)),0,1)
HV_BUILD_PARAMS_mvp = MPEG2_EN $(if $(filter 1,$(HV_AVC_BUILD)),0,1)
HV_BUILD_PARAMS_itq = MPEG2_EN $(if $(filter 1,$(HV_AVC_BUILD)),0,1)
HV_BUILD_PARAMS_ipred = INTER_EN 1 MPEG2_EN $(if $(filter 1,$(HV_AVC_BUILD)),0,1)

ifeq ($(HV_UNIT),top)
export DESIGN_NAME = hv_top
export DESIGN_NICKNAME = hv_top_$(HV_TOP_BUILD)
export VERILOG_TOP_PARAMS = $(shell sed -n 's/^-G\([A-Za-z0-9_]*\)=\(.*\)$$/\1 \2/p' $(HV_ROOT)/rtl/hv_$(HV_TOP_BUILD).f)
else ifneq ($(HV_BUILD_PARAMS_$(HV_UNIT)),)
export DESIGN_NAME = hv_$(HV_UNIT)
export DESIGN_NICKNAME = hv_$(HV_UNIT)_$(HV_TOP_BUILD)
export VERILOG_TOP_PARAMS = $(HV_BUILD_PARAMS_$(HV_UNIT))
else
export DESIGN_NAME = hv_$(HV_UNIT)
export DESIGN_NICKNAME = hv_$(HV_UNIT)
endif

# modules whose netlists come from their own runs
export SYNTH_BLACKBOXES = $(HV_BLACKBOXES)

# a unit netlist gets the parameters it was made with beside it (hv_params.v)
ifneq ($(HV_UNIT),top)
export SYNTH_CANONICALIZE_TCL = $(HV_SYN_DIR)/hv_unit_params.tcl
endif

HV_FILES := $(shell python3 $(HV_SYN_DIR)/hv_flist.py $(HV_ROOT) $(HV_UNIT) $(HV_TOP_BUILD))
ifeq ($(strip $(HV_FILES)),)
$(error no source files for $(DESIGN_NAME))
endif

export VERILOG_FILES = $(HV_FILES)
export VERILOG_DEFINES = -D HV_ASAP7_MACROS
export SDC_FILE = $(HV_SYN_DIR)/constraint.sdc

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SYNTH_MEMORY_MAX_BITS = 4096

# corners, slow for setup and fast for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# every macro that hv_ram_sp and hv_ram_1r1w can select
HV_MACROS = \
  fakeregfile_32x46 \
  fakeregfile_64x64 \
  fakeregfile_128x64 \
  fakeram7_64x21 \
  fakeram7_64x25 \
  fakeram7_64x28 \
  fakeram7_64x256 \
  fakeram7_128x64 \
  fakeram7_256x32 \
  fakeram7_256x34 \
  fakeram7_256x256 \
  fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach macro,$(HV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# floorplan and placement, used only for unit runs
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

# units whose ports outnumber the pin positions on the edge of the die that the
# utilization gives, which is two tracks apart on M4 and M5, take pins on M6 and M7
# as well and one track apart
HV_WIDE_UNITS := dbf_wr nbr
ifneq ($(filter $(HV_UNIT),$(HV_WIDE_UNITS)),)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# the reset exception in the constraints is lifted when the clock tree is built, and
# the hold buffers are allowed from then on, in both stages that repair hold
export PRE_CTS_TCL = $(HV_SYN_DIR)/hv_pre_cts.tcl
export PRE_GLOBAL_ROUTE_TCL = $(HV_SYN_DIR)/hv_hold_cells.tcl
