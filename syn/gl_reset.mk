GL_RESET_DIR ?= build/gl_reset
GL_RESET_BUILDS ?= $(SYN_TOP_BUILDS)
GL_VMEM_KB ?= 9000000

gl_cells = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
gl_avc_build = $(if $(shell grep -sx -- '-GAVC_BUILD=1' rtl/hv_$(1).f),1,0)

.PHONY: gl_reset $(addprefix gl_reset_,$(SYN_TOP_BUILDS))

gl_reset: $(addprefix gl_reset_,$(GL_RESET_BUILDS))

# the netlists of one build, the cell models and the macro models in Icarus, every
# storage element starting at x. The netlists are not prerequisites, because their
# rules run the flow. The builds run one after the other to bound the memory.
$(addprefix gl_reset_,$(SYN_TOP_BUILDS)): gl_reset_%: syn_check_env
	@rm -rf $(GL_RESET_DIR)/$* && mkdir -p $(GL_RESET_DIR)/$*
	python3 $(SYN_DIR)/hv_gl_join.py --cells $(gl_cells) --library $(GL_RESET_DIR)/$*/cells.v \
		--output $(GL_RESET_DIR)/$*/netlist.v $(call syn_results,top_$*)/1_2_yosys.v $(call syn_netlists,$*) \
		> $(GL_RESET_DIR)/$*/netlist.log || { cat $(GL_RESET_DIR)/$*/netlist.log; exit 1; }
	ulimit -v $(GL_VMEM_KB) && /usr/bin/time -v -o $(GL_RESET_DIR)/$*/compile_time.txt \
		iverilog -g2012 -o $(GL_RESET_DIR)/$*/sim.vvp -s hv_gl_reset_tb -Phv_gl_reset_tb.AVC_BUILD=$(call gl_avc_build,$*) \
		$(SYN_DIR)/hv_gl_reset_tb.sv $(GL_RESET_DIR)/$*/netlist.v $(GL_RESET_DIR)/$*/cells.v rtl/common/asap7/*.sv \
		> $(GL_RESET_DIR)/$*/compile.log 2>&1 || { cat $(GL_RESET_DIR)/$*/compile.log; exit 1; }
	@! grep -i -m20 -e warning -e sorry $(GL_RESET_DIR)/$*/compile.log || { echo "iverilog warned on the $* netlist" >&2; exit 1; }
	ulimit -v $(GL_VMEM_KB) && /usr/bin/time -v -o $(GL_RESET_DIR)/$*/run_time.txt vvp -n $(GL_RESET_DIR)/$*/sim.vvp \
		> $(GL_RESET_DIR)/$*/sim.log 2>&1 || { cat $(GL_RESET_DIR)/$*/sim.log; exit 1; }
	@grep -q '^PASS' $(GL_RESET_DIR)/$*/sim.log || { cat $(GL_RESET_DIR)/$*/sim.log; echo "no PASS line for $*" >&2; exit 1; }
	@echo "$*: $$(grep '^PASS' $(GL_RESET_DIR)/$*/sim.log)"
	@echo "$*: $$(tail -1 $(GL_RESET_DIR)/$*/netlist.log)"
	@for step in compile run; do \
		echo "$*: $$step $$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' $(GL_RESET_DIR)/$*/$${step}_time.txt) wall," \
			"$$(sed -n 's/.*Maximum resident set size (kbytes): //p' $(GL_RESET_DIR)/$*/$${step}_time.txt) kB peak"; \
	done
