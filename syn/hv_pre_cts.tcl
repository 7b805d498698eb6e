source [file join [file dirname [info script]] hv_time_resets.tcl]
source [file join [file dirname [info script]] hv_hold_cells.tcl]
