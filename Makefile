SHELL := /bin/bash
.DEFAULT_GOAL := ci

BUILD := build
JOBS ?= 2
export TMPDIR := /tmp

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

UNITS := bsf vld itq ipred dbf mif nbr cmd interp mcf mvp
BUILDS := full avc
CI_JOBS ?= $(shell nproc)

.PHONY: ci lint elab test unit mutants clean $(addprefix lint_,$(BUILDS)) $(addprefix elab_,$(BUILDS))

# the independent steps run side by side
ci:
	$(MAKE) lint
	$(MAKE) -j$(CI_JOBS) test elab
	$(MAKE) mutants MUTANT_JOBS=$(CI_JOBS)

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
unit: $(addprefix unit_,$(UNITS))

test: unit test_top

-include $(foreach u,$(UNITS),dv/unit/$(u)/Makefile.inc)
-include dv/tb/Makefile.inc
-include dv/tests/Makefile.inc

mutants:
	bash scripts/mutants.sh run

clean:
	rm -rf $(BUILD) obj_full obj_avc
