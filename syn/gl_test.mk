GL_TEST_BUILD ?= full
GL_TEST_CASE ?= clip_i48_q26
GL_TEST_JOBS ?= 2
GL_TEST_DIR := build/gl_test
gl_work := $(GL_TEST_DIR)/$(GL_TEST_BUILD)

# one library per unit instance of hv_top, hv_dbf with its four blocks
gl_units := $(SYN_SHARED_UNITS) $(SYN_BUILD_UNITS)
gl_designs = $(if $(filter $(SYN_BUILD_UNITS),$(1)),$(1)_$(GL_TEST_BUILD),$(1) $(SYN_SPLIT_$(1)))
gl_library = $(gl_work)/lib_$(1)/libhv_$(1).a
gl_wrapper = $(gl_work)/lib_$(1)/hv_$(1).sv
gl_rams := $(wildcard rtl/common/asap7/*.sv)

# the compile of the netlists takes far longer than the case, so -O1 is enough
gl_vflags := -Wno-fatal --x-assign unique --x-initial unique
gl_cflags := OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0

.PHONY: gl_test gl_netlists

# functional models of the standard cells from the Liberty files of the flow, the macros as
# black boxes. A cell without a function, such as the clock gates, gets no model and so
# stops the build of a netlist that uses it. The flops are simulated once before use.
$(GL_TEST_DIR)/cells.il: $(SYN_DIR)/hv_gl_cells_tb.sv | syn_check_env
	@mkdir -p $(@D)
	set -e; libs="$(syn_liberty)"; test -n "$$libs"; \
	for lib in $$libs; do \
		case $${lib##*/} in \
			fake*) echo "read_liberty -lib $$lib" ;; \
			*) echo "read_liberty -ignore_miss_func $$lib" ;; \
		esac; \
	done > $(GL_TEST_DIR)/cells.ys
	printf 'proc\nwrite_rtlil %s\nwrite_verilog -noattr %s\n' $@.part $(GL_TEST_DIR)/cells.v >> $(GL_TEST_DIR)/cells.ys
	yosys -q -l $(GL_TEST_DIR)/cells.log -s $(GL_TEST_DIR)/cells.ys
	verilator --binary --timing -Wno-fatal --top-module hv_gl_cells_tb --Mdir $(GL_TEST_DIR)/cells_check \
		$(GL_TEST_DIR)/cells.v $(SYN_DIR)/hv_gl_cells_tb.sv > $(GL_TEST_DIR)/cells_check.log 2>&1 \
		|| { tail -20 $(GL_TEST_DIR)/cells_check.log; exit 1; }
	$(GL_TEST_DIR)/cells_check/Vhv_gl_cells_tb | tee $(GL_TEST_DIR)/cells_check.txt
	grep -q '^PASS' $(GL_TEST_DIR)/cells_check.txt
	mv $@.part $@

# the netlists of make synth are never remade here, a missing one stops the run
gl_netlists: $(GL_TEST_DIR)/cells.il
	python3 $(SYN_DIR)/hv_gl_flatten.py $(gl_work) $< \
		$(call syn_results,top_$(GL_TEST_BUILD))/1_2_yosys.v $(call syn_netlists,$(GL_TEST_BUILD))

$(foreach unit,$(gl_units),$(foreach design,$(call gl_designs,$(unit)),$(gl_work)/hv_$(design).v)) \
	$(gl_work)/hv_top_$(GL_TEST_BUILD).v: gl_netlists ;

# Verilator ends before the compile starts, so the two never hold their memory at once
define gl_library_rule
$(call gl_library,$(1)): $(foreach design,$(call gl_designs,$(1)),$(gl_work)/hv_$(design).v) $(gl_rams)
	rm -rf $$(@D)
	verilator --cc --lib-create hv_$(1) --top-module hv_$(1) $(gl_vflags) --Mdir $$(@D) \
		$(gl_rams) $$(filter %.v,$$^) > $$(@D).log 2>&1 || { tail -20 $$(@D).log; exit 1; }
	$(MAKE) -j $(GL_TEST_JOBS) -C $$(@D) -f Vhv_$(1).mk $(gl_cflags) >> $$(@D).log 2>&1 \
		|| { tail -20 $$(@D).log; exit 1; }
endef
$(foreach unit,$(gl_units),$(eval $(call gl_library_rule,$(unit))))

# The harness leaves out the checkers, which bind to signals that a netlist no longer has, and
# its monitors, which bind into units that are libraries here, so the case is judged at the
# ports of hv_top.
$(gl_work)/obj/hv_sim: $(gl_work)/hv_top_$(GL_TEST_BUILD).v $(foreach unit,$(gl_units),$(call gl_library,$(unit))) \
		$(HV_TB_CXX) $(HV_MODEL_CXX) $(HV_TB_HEADERS)
	rm -rf $(@D)
	verilator --cc --exe --build -j $(GL_TEST_JOBS) --top-module hv_top $(gl_vflags) \
		$(addprefix -MAKEFLAGS ,$(gl_cflags)) -CFLAGS "-std=c++17 -DHV_TB_NO_MONITORS $(HV_TB_INC)" -o hv_sim --Mdir $(@D) \
		$(gl_rams) $< $(foreach unit,$(gl_units),$(call gl_wrapper,$(unit)) $(abspath $(call gl_library,$(unit)))) \
		$(abspath $(filter-out %/hv_tb_dpi.cpp,$(HV_TB_CXX)) $(HV_MODEL_CXX)) > $(@D).log 2>&1 || { tail -20 $(@D).log; exit 1; }

# the case runs as in test_top, and passes only with its own RESULT PASS line
gl_test: $(gl_work)/obj/hv_sim clips
	rm -rf $(gl_work)/logs
	HV_OBJ_FULL=$(abspath $(gl_work)/obj) HV_OBJ_AVC=$(abspath $(gl_work)/obj) HV_TEST_LOGS=$(abspath $(gl_work)/logs) \
		bash dv/tests/run_top.sh $(GL_TEST_CASE)
	grep -q '^RESULT PASS' $(gl_work)/logs/$(GL_TEST_CASE).log
