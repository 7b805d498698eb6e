source $::env(SCRIPTS_DIR)/load.tcl

# the routed design with the parasitics that the final stage extracted
load_design 6_final.odb 6_final.sdc
set spef [file join $::env(RESULTS_DIR) 6_final.spef]
if {![file exists $spef]} {
  error "no extracted parasitics in $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

set block [ord::get_db_block]
set dbu [[[ord::get_db] getTech] getDbUnitsPerMicron]
set report [open [file join $::env(REPORTS_DIR) hv_pnr.txt] w]
puts $report [format "design %s stage route period %.0f" $::env(DESIGN_NICKNAME) \
  [get_property [get_clocks clk] period]]

# cells, macros and the core they fill
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts $report [format "cells %d area %.1f" $cells $cell_area]
puts $report [format "macros %d area %.1f" $macros $macro_area]
puts $report [format "core %.1f utilization %.3f" $core_area [expr {($cell_area + $macro_area) / $core_area}]]

# every signal net with two or more pins must carry routed wire
set nets 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $report "nets $nets unrouted [llength $unrouted]"
foreach name [lrange $unrouted 0 9] {
  puts $report "unrouted $name"
}

# violations that the detailed router left, as its final report lists them
set drc_file [file join $::env(REPORTS_DIR) 5_route_drc.rpt]
if {![file exists $drc_file]} {
  error "no detailed route report $drc_file"
}
set drc_channel [open $drc_file]
set violations [regexp -all -line {^\s*violation type:} [read $drc_channel]]
close $drc_channel

# the router's log gives the same count after its last iteration, and a report
# whose form has changed shows up as a difference
set log_file [file join $::env(LOG_DIR) 5_2_route.log]
set log_channel [open $log_file]
set logged [regexp -all -inline -line {Number of violations = (\d+)} [read $log_channel]]
close $log_channel
if {[llength $logged] == 0} {
  error "no violation count in $log_file"
}
if {[lindex $logged end] != $violations} {
  error "$drc_file lists $violations violations, $log_file ends with [lindex $logged end]"
}
puts $report "drc $violations"

# setup and hold at both corners
proc worst_path {corner delay} {
  set worst ""
  foreach path_end [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1 -endpoint_path_count 1] {
    if {$worst eq "" || [get_property $path_end slack] < [get_property $worst slack]} {
      set worst $path_end
    }
  }
  return $worst
}
# path objects die with the next search, so each path is read out before the totals
foreach {check delay} {setup max hold min} {
  foreach corner {WC BC} {
    set path [worst_path $corner $delay]
    if {$path eq ""} {
      error "no constrained $check path at $corner in $::env(DESIGN_NAME)"
    }
    set slack [get_property $path slack]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    puts $report [format "%s %s slack %.1f tns %.1f failing %d from %s to %s" $check $corner $slack \
      [total_negative_slack -corner $corner -$delay] [sta::endpoint_violation_count $delay] $start $end]
  }
}
close $report

# the worst paths in full
set paths [file join $::env(REPORTS_DIR) hv_pnr_paths.txt]
report_checks -path_delay max -corner WC -group_path_count 3 -digits 1 > $paths
report_checks -path_delay min -corner BC -group_path_count 3 -digits 1 >> $paths
