source $::env(SCRIPTS_DIR)/load.tcl

# after synthesis net delays come from pin loads alone, after placement from estimated wires
set stage $::env(HV_STA_STAGE)
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
} elseif {$stage eq "place"} {
  load_design 3_place.odb 3_place.sdc
  estimate_parasitics -placement
} else {
  error "unknown stage $stage"
}

# instance counts and area
set block [ord::get_db_block]
set dbu [[[ord::get_db] getTech] getDbUnitsPerMicron]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
set macro_masters {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
    dict incr macro_masters [$master getName]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}

# combinational cells between the start and end points
proc logic_levels {path_end} {
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  set skip {}
  foreach pin [list $start $end] {
    if {[get_property $pin is_port] != 1} {
      lappend skip [get_full_name [get_cells -of_objects $pin]]
    }
  }
  set seen {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin is_port] == 1} {
      continue
    }
    set inst [get_full_name [get_cells -of_objects $pin]]
    if {[lsearch -exact $skip $inst] < 0 && [lsearch -exact $seen $inst] < 0} {
      lappend seen $inst
    }
  }
  return [llength $seen]
}

proc worst_path {corner delay args} {
  set worst ""
  foreach path_end [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 \
                      -endpoint_path_count 1 {*}$args] {
    if {$worst eq "" || [get_property $path_end slack] < [get_property $worst slack]} {
      set worst $path_end
    }
  }
  return $worst
}

proc class_slack {args} {
  set path_end [worst_path WC max {*}$args]
  if {$path_end eq ""} {
    return "none"
  }
  return [format %.1f [get_property $path_end slack]]
}

set report [open $::env(REPORTS_DIR)/hv_sta_$stage.txt w]
puts $report "design $::env(DESIGN_NAME), stage $stage, clock period [get_property [get_clocks clk] period] ps"
puts $report "standard cells $cells, area [format %.1f $cell_area] um2"
puts $report "macros $macros, area [format %.1f $macro_area] um2"
dict for {name count} $macro_masters {
  puts $report "  $name x $count"
}

# path objects die with the next search, so the setup path is read out first
set setup [worst_path WC max]
if {$setup eq ""} {
  error "no constrained setup path in $::env(DESIGN_NAME)"
}
set setup_slack [get_property $setup slack]
set setup_start [get_full_name [get_property $setup startpoint]]
set setup_end [get_full_name [get_property $setup endpoint]]
set setup_levels [logic_levels $setup]
set failing [sta::endpoint_violation_count max]
set tns [total_negative_slack -corner WC -max]

# port paths depend on the assumed port budgets, so they are reported apart from internal paths
set storage [all_registers]
foreach master [dict keys $macro_masters] {
  set storage [concat $storage [get_cells -filter "ref_name == $master" *]]
}
set data_inputs [all_inputs -no_clocks]
group_path -name in2out -from $data_inputs -to [all_outputs]
group_path -name in2reg -from $data_inputs -to $storage
group_path -name reg2out -from $storage -to [all_outputs]
set internal_slack [class_slack -path_group clk]
set in2reg_slack [class_slack -path_group in2reg]
set reg2out_slack [class_slack -path_group reg2out]
set in2out_slack [class_slack -path_group in2out]

set hold [worst_path BC min]
set hold_slack [expr {$hold eq "" ? "none" : [format %.1f [get_property $hold slack]]}]

puts $report "setup WC: worst slack [format %.1f $setup_slack] ps, tns [format %.1f $tns] ps, failing endpoints $failing"
puts $report "  from $setup_start"
puts $report "  to $setup_end"
puts $report "  logic levels $setup_levels"
puts $report "setup WC by group: internal $internal_slack, in2reg $in2reg_slack, reg2out $reg2out_slack, in2out $in2out_slack"
puts $report "hold BC: worst slack $hold_slack ps, ideal clocks and no hold repair"
puts $report [format "summary %s %s cells=%d macros=%d wns_wc=%.1f internal=%s failing=%d levels=%d start=%s end=%s" \
  $::env(DESIGN_NAME) $stage $cells $macros $setup_slack $internal_slack $failing $setup_levels \
  $setup_start $setup_end]
close $report

# the worst paths in full
set paths $::env(REPORTS_DIR)/hv_sta_${stage}_paths.txt
report_checks -path_delay max -corner WC -group_path_count 3 -fields {fanout cap slew} \
  -digits 1 > $paths
report_checks -path_delay min -corner BC -group_path_count 1 -digits 1 >> $paths
