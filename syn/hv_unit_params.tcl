# The netlist of a unit does not keep the parameters it was made with, so the unit is
# elaborated once more as a black box under a probe and the probe is written out. The
# probe instance lists every parameter, defaults included, in the form that the black
# boxes of the parent netlist use, and the linked timing compares the two.
set probe_source [file join $::env(RESULTS_DIR) hv_params_probe.sv]
set overrides {}
dict for {name value} [env_var_or_empty VERILOG_TOP_PARAMS] {
  lappend overrides ".$name\($value\)"
}
set probe [open $probe_source w]
puts $probe "module hv_params_probe;\n  $::env(DESIGN_NAME) #([join $overrides ,]) unit ();\nendmodule"
close $probe

# the copy keeps only the liberty cells, which the RAM wrappers instantiate
yosys design -push-copy
yosys delete =* =A:liberty_cell %d
yosys read_slang -D SYNTHESIS --compat=vcs --ignore-assertions {*}[env_var_or_empty VERILOG_DEFINES] \
  --top hv_params_probe --blackboxed-module $::env(DESIGN_NAME) {*}$::env(VERILOG_FILES) $probe_source
yosys write_verilog -nohex -nodec -noattr [file join $::env(RESULTS_DIR) hv_params.v]
yosys design -pop
file delete $probe_source
