foreach file [concat $::env(HV_TOP_NETLIST) $::env(HV_UNIT_NETLISTS)] {
  if {![file readable $file]} {
    error "missing netlist $file"
  }
}

# A black box carries the parameter values of its instance, and a unit run records those it
# was made with in hv_params.v beside its netlist, in the same form. Every box of every
# netlist must match the record of the netlist linked for it, so that a netlist made for
# another build is never timed in its place.
set box_pattern {(\S+) #\(\n((?:\s+\.\w+\([^()\n]*\),?\n)*)\s*\) (\S+) \(}

proc read_text {file} {
  set channel [open $file]
  set text [read $channel]
  close $channel
  return $text
}

proc param_list {body} {
  set params {}
  foreach {pair name value} [regexp -all -inline {\.(\w+)\(([^()\n]*)\)} $body] {
    dict set params $name $value
  }
  return $params
}

proc black_boxes {text} {
  set boxes {}
  foreach {match module body instance} [regexp -all -inline $::box_pattern $text] {
    lappend boxes [list $module [string trimleft $instance \\] [param_list $body]]
  }
  return $boxes
}

set failures {}
set made_with {}
foreach file $::env(HV_UNIT_NETLISTS) {
  set record [file join [file dirname $file] hv_params.v]
  if {![file readable $record]} {
    lappend failures "$file: no parameter record $record"
    continue
  }
  # the record is written before the netlist, so a newer one belongs to a later run
  if {[file mtime $record] > [file mtime $file]} {
    lappend failures "$file: parameter record $record is newer than the netlist"
    continue
  }
  # a unit without parameters has a probe instance without a parameter list
  set probes [regexp -all -inline {\n  (\S+) (?:#\(\n((?:\s+\.\w+\([^()\n]*\),?\n)*)\s*\) )?unit \(} [read_text $record]]
  if {[llength $probes] != 3} {
    lappend failures "$file: cannot read the parameters from $record"
    continue
  }
  lassign $probes match module body
  set params [param_list $body]
  if {[dict exists $made_with $module]} {
    lappend failures "$file: a second netlist of $module, after [lindex [dict get $made_with $module] 0]"
    continue
  }
  dict set made_with $module [list $file $params]
}

# OpenSTA does not read parameter values, so every netlist is read through a copy without them
set copies {}
set index 0
foreach file [concat $::env(HV_UNIT_NETLISTS) $::env(HV_TOP_NETLIST)] {
  set text [read_text $file]
  set copy $::env(HV_REPORTS)/hv_linked_unit$index.v
  if {$file eq $::env(HV_TOP_NETLIST)} {
    set copy $::env(HV_REPORTS)/hv_linked_top.v
  }
  foreach box [black_boxes $text] {
    lassign $box module instance params
    if {![dict exists $made_with $module]} {
      lappend failures "$file: $instance ($module) has parameters but no linked netlist with a record"
      continue
    }
    lassign [dict get $made_with $module] netlist made
    set matched 1
    foreach name [lsort -unique [concat [dict keys $params] [dict keys $made]]] {
      set wanted [expr {[dict exists $params $name] ? [dict get $params $name] : "absent"}]
      set got [expr {[dict exists $made $name] ? [dict get $made $name] : "absent"}]
      if {$wanted ne $got} {
        lappend failures "$file: $instance ($module) has $name $wanted, but $netlist was made with $got"
        set matched 0
      }
    }
    if {$matched} {
      puts "parameters of $instance ($module) match $netlist"
    }
  }
  regsub -all {\s#\(\n(?:\s+\.\w+\([^()\n]*\),?\n)*\s*\)} $text {} text
  set channel [open $copy w]
  puts -nonewline $channel $text
  close $channel
  lappend copies $copy
  incr index
}
if {$failures ne ""} {
  error "parameter check of the linked netlists failed:\n[join $failures \n]"
}

# slow corner only, the linked run times setup
foreach lib $::env(HV_LIBERTY) {
  read_liberty $lib
}
foreach copy $copies {
  read_verilog $copy
}
link_design $::env(HV_TOP)

set ::env(DESIGN_NAME) $::env(HV_TOP)
read_sdc [file join [file dirname [info script]] constraint.sdc]

# the same margin for wires and clock skew as the unit runs
set uncertainty 200
set_clock_uncertainty -setup $uncertainty [get_clocks clk]
set period [get_property [get_clocks clk] period]
set units $::env(HV_UNITS)

proc unit_of {name} {
  set head [lindex [split $name /] 0]
  if {[string first / $name] >= 0 && [lsearch -exact $::units $head] >= 0} {
    return $head
  }
  return top
}

# leaf cells, area and macros, in total and per unit instance
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
set ref_count {}
set unit_cells {}
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  dict incr ref_count [get_property $inst ref_name]
  dict incr unit_cells [unit_of [get_full_name $inst]]
}
set macro_masters {}
dict for {ref count} $ref_count {
  # a unit without its netlist is linked as an empty black box, which the check finds
  set lib_cell [lindex [get_lib_cells -quiet */$ref] 0]
  if {$lib_cell eq ""} {
    continue
  }
  set area [expr {$count * [get_property $lib_cell area]}]
  if {[string match fake* $ref]} {
    incr macros $count
    set macro_area [expr {$macro_area + $area}]
    dict set macro_masters $ref $count
  } else {
    incr cells $count
    set cell_area [expr {$cell_area + $area}]
  }
}

proc logic_levels {path_end} {
  set skip {}
  foreach pin [list [get_property $path_end startpoint] [get_property $path_end endpoint]] {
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

proc worst_path {args} {
  set worst ""
  foreach path_end [find_timing_paths -path_delay max -group_path_count 1 -endpoint_path_count 1 {*}$args] {
    if {$worst eq "" || [get_property $path_end slack] < [get_property $worst slack]} {
      set worst $path_end
    }
  }
  return $worst
}

proc setup_slack {args} {
  set path_end [worst_path {*}$args]
  if {$path_end eq ""} {
    return "none"
  }
  return [format %.1f [get_property $path_end slack]]
}

set lines {}
lappend lines [format "design %s stage linked period %.0f uncertainty %d" $::env(HV_DESIGN) $period $uncertainty]
lappend lines [format "cells %d area %.1f" $cells $cell_area]
lappend lines [format "macros %d area %.1f" $macros $macro_area]
dict for {name count} $macro_masters {
  lappend lines "macro $name $count"
}
foreach unit $units {
  lappend lines "instance $unit cells [expr {[dict exists $unit_cells $unit] ? [dict get $unit_cells $unit] : 0}]"
}

set setup [worst_path]
if {$setup eq ""} {
  error "no constrained setup path"
}

# path objects die with the next search, so the worst path is read out first
set setup_slack [get_property $setup slack]
set setup_levels [logic_levels $setup]
set setup_start [get_full_name [get_property $setup startpoint]]
set setup_end [get_full_name [get_property $setup endpoint]]
lappend lines [format "setup %.1f tns %.1f failing %d levels %d" $setup_slack \
  [total_negative_slack -max] [sta::endpoint_violation_count max] $setup_levels]
lappend lines "from $setup_start"
lappend lines "to $setup_end"

# worst slack of the data pins in each unit instance
set endpoints [all_registers -edge_triggered -data_pins]
foreach master [dict keys $macro_masters] {
  set endpoints [concat $endpoints [get_pins -of_objects [get_cells -hierarchical -filter "ref_name == $master" *] \
                                      -filter "direction == input"]]
}
set unit_slack {}
foreach pin $endpoints {
  set unit [unit_of [get_full_name $pin]]
  set slack [get_property $pin slack_max]
  if {$slack ne "" && abs($slack) < 1e20 &&
      (![dict exists $unit_slack $unit] || $slack < [dict get $unit_slack $unit])} {
    dict set unit_slack $unit $slack
  }
}
foreach unit $units {
  if {[dict exists $unit_slack $unit]} {
    lappend lines [format "unit %s %.1f" $unit [dict get $unit_slack $unit]]
  }
}

# the port of a unit that a leaf pin reaches through its net, or "" at the top
proc unit_port {pin unit} {
  set name [get_full_name [get_nets -of_objects $pin]]
  set port [string range $name [string length $unit/] end]
  if {[get_pins -quiet $unit/$port] ne ""} {
    return $port
  }
  return ""
}

# paths that leave each unit through its output pins, with the units they pass
# through. at every crossing the arrival at the driver is the input delay the
# receiving port sees, and the rest of the path is the output delay of the driver
set crossings {}
set port_delays {}
foreach unit $units {
  set outputs [get_pins -quiet -of_objects [get_cells -quiet $unit] -filter "direction == output"]
  if {$outputs eq "" || ![dict exists $unit_cells $unit]} {
    continue
  }
  foreach path_end [find_timing_paths -path_delay max -through $outputs -group_path_count 20 \
                      -endpoint_path_count 1] {
    set slack [get_property $path_end slack]
    set points [get_property $path_end points]
    set chain {}
    set previous ""
    set previous_unit ""
    foreach point $points {
      set pin [get_property $point pin]
      set name [get_full_name $pin]
      set here [unit_of $name]
      if {$here ne [lindex $chain end]} {
        lappend chain $here
      }
      if {$previous ne "" && $here ne $previous_unit && $here ne "top" && $previous_unit ne "top"} {
        set arrival [get_property $previous arrival]
        set in_port [regsub {\[\d+\]$} [unit_port $pin $here] {}]
        set out_port [regsub {\[\d+\]$} [unit_port [get_property $previous pin] $previous_unit] {}]
        set out_delay [expr {$period - $uncertainty - $arrival - $slack}]
        foreach {key delay} [list "$here input $in_port" $arrival "$previous_unit output $out_port" $out_delay] {
          if {[lindex $key 2] ne "" && (![dict exists $port_delays $key] || $delay > [dict get $port_delays $key])} {
            dict set port_delays $key $delay
          }
        }
      }
      set previous $point
      set previous_unit $here
    }
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    if {[llength $chain] > 1 && ![dict exists $crossings [list $start $end]]} {
      dict set crossings [list $start $end] [list $slack [join $chain >]]
    }
  }
}
set sorted {}
dict for {ends value} $crossings {
  lappend sorted [list [lindex $value 0] {*}$ends [lindex $value 1]]
}
foreach crossing [lrange [lsort -real -index 0 $sorted] 0 39] {
  lappend lines [format "cross %.1f %s %s %s" {*}$crossing]
}
foreach key [lsort [dict keys $port_delays]] {
  lappend lines [format "port %s %s %s %.1f" {*}$key [dict get $port_delays $key]]
}

# the block's own ports carry the budgets, so their paths are reported apart
set storage [all_registers]
foreach master [dict keys $macro_masters] {
  set storage [concat $storage [get_cells -hierarchical -filter "ref_name == $master" *]]
}
set data_inputs [all_inputs -no_clocks]
group_path -name in2out -from $data_inputs -to [all_outputs]
group_path -name in2reg -from $data_inputs -to $storage
group_path -name reg2out -from $storage -to [all_outputs]
lappend lines "class internal [setup_slack -path_group clk]\
  in2reg [setup_slack -path_group in2reg]\
  reg2out [setup_slack -path_group reg2out]\
  in2out [setup_slack -path_group in2out]"

set report [open $::env(HV_REPORTS)/hv_sta_linked.txt w]
puts $report [join $lines \n]
close $report

report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 -fields {fanout cap slew} \
  -digits 1 > $::env(HV_REPORTS)/hv_sta_linked_paths.txt
