SHELL := /bin/bash
.DEFAULT_GOAL := ci

BUILD := build
JOBS ?= 2
export TMPDIR := /tmp

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

UNITS := bsf vld itq idct mq ipred dbf mif nbr cmd interp mcf mvp mvp_m2 cabac jpeg vld_m2
BUILDS := full avc
CI_JOBS ?= $(shell nproc)

# CPU_LOG=FILE records the CPU time of every recipe line by its target, and
# scripts/cpu_time.sh report FILE sums it by target and by step
ifdef CPU_LOG
override CPU_LOG := $(abspath $(CPU_LOG))
export CPU_LOG
SHELL := $(CURDIR)/scripts/cpu_time.sh
.SHELLFLAGS = sh $(CPU_LOG) $@ -c
endif

.PHONY: ci lint elab test unit mutants perf clean model_mpeg2 $(addprefix lint_,$(BUILDS)) $(addprefix elab_,$(BUILDS))

# lint first, with the stream writers built beside it, then every other step
# side by side. Make starts a goal early only when nothing it needs is still
# building, so with the writers ready the top-level simulators and clips,
# which lead to the longest case, take the first job slots. The mutants run at
# a lower priority.
# Every Verilator build compiles through the object cache of scripts/mutants.sh,
# so the runtime and the model compile once for both builds and for the mutants.
CI_FIRST := sim_full clips sim_avc tb_unit

ci: export OBJCACHE = bash $(CURDIR)/scripts/mutants.sh cc
ci: export HV_OBJ_CACHE = $(CURDIR)/$(BUILD)/objcache
ci: export HV_MUTANT_ROOT = $(CURDIR)
ci:
	$(MAKE) -j$(CI_JOBS) lint $(HV_STREAMGEN) $(HV_FIELDGEN)
	$(MAKE) -j$(CI_JOBS) $(CI_FIRST) test elab mutants HV_TB_JOBS=$(CI_JOBS) HV_TEST_JOBS=$(CI_JOBS) \
		HV_CLIP_JOBS=$(CI_JOBS) MUTANT_JOBS=$(CI_JOBS) MUTANT_NICE="nice -n 10"

# lint: verilator and slang on each shipped build, checkers included
lint: $(addprefix lint_,$(BUILDS))

$(addprefix lint_,$(BUILDS)): lint_%:
	$(VERILATOR) --lint-only -Wall -F rtl/hv_$*.f -F rtl/hv_chk.f --top-module hv_top
	$(SLANG) -q --error-limit=0 -Werror -F rtl/hv_$*.f -F rtl/hv_chk.f --top hv_top

# elab: yosys reads the whole design and checks it
elab: $(addprefix elab_,$(BUILDS))

$(addprefix elab_,$(BUILDS)): elab_%:
	@mkdir -p $(BUILD)
	$(YOSYS) -q -l $(BUILD)/elab_$*.log -s syn/elab_$*.ys

# tests
unit: $(addprefix unit_,$(UNITS)) unit_vld_m2_stage unit_jpeg_mcu unit_vld_mbaff unit_cabac_mbaff unit_mvp_mbaff

test: unit test_top model_mpeg2

# the MPEG-2 reference model against ffmpeg on the clips of its list
model_mpeg2:
	HV_CLIP_JOBS=$(HV_CLIP_JOBS) CXX="$${OBJCACHE:+$$OBJCACHE }$(CXX)" sh dv/model/run_mpeg2_clips.sh

-include dv/unit/m2data/Makefile.inc
-include $(foreach u,$(UNITS),dv/unit/$(u)/Makefile.inc)
-include dv/tb/Makefile.inc
-include dv/tests/Makefile.inc

# synthesis and timing, run outside ci
include syn/Makefile.inc

# the testbenches and streams of the design are built once here, and each mutant
# copies them and rebuilds only what its fault touches. The tests are those that
# the rows of the enabled units name, which need not be their unit's own bench.
MUTANT_TESTS := $(shell awk -F'\t' 'FILENAME == ARGV[1] { enabled[$$1] = 1; next } FNR > 1 && enabled[$$2] { print $$8 }' \
	dv/mutants/enabled_units.txt dv/mutants/table.tsv | sort -u)
MUTANT_PREBUILT := $(foreach test,$(MUTANT_TESTS),$(test)_build $(test)_quick_build \
	$(filter $(test)_streams,unit_dbf_streams unit_vld_streams unit_mvp_streams)) \
	build/tb/hv_streamgen build/tb/hv_fieldgen

mutants: $(MUTANT_PREBUILT)
	$(MUTANT_NICE) bash scripts/mutants.sh run

clean:
	rm -rf $(BUILD) obj_full obj_avc
