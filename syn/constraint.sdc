set clk_period 2353
set io_max_delay [expr {0.3 * $clk_period}]
set io_min_delay 50

create_clock -name clk -period $clk_period [get_ports clk]

# data and reset ports
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_max_delay $inputs
set_input_delay -clock clk -min $io_min_delay $inputs
set_output_delay -clock clk -max $io_max_delay [all_outputs]
set_output_delay -clock clk -min $io_min_delay [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]

# the reset net is one unbuffered net until placement repairs it, so its
# recovery and removal checks mean nothing before then. they are excluded
# here and restored at the start of clock tree synthesis by hv_time_resets.tcl.
set_false_path -to [all_registers -async_pins]

# at the top rst_n only feeds the two-stage synchroniser, whose release is
# synchronous by construction, so the port itself is never timed
if {$::env(DESIGN_NAME) eq "hv_top"} {
  set_false_path -from [get_ports rst_n]
}
