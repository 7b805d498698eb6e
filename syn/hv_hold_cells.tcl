# The platform keeps every *xp* cell out of the flow, and that takes in the hold
# buffers HB1xp67 to HB4xp67, which are made to add delay. Without them the hold
# repair at the fast corner pads each input path with chains of BUFx2 and stops at
# its buffer limit. The list is rewritten without them before the stage applies it.
set hv_dont_use {}
foreach pattern $::env(DONT_USE_CELLS) {
  foreach cell [get_lib_cells -quiet */$pattern] {
    set name [get_name $cell]
    if {![string match HB*xp67_* $name]} {
      lappend hv_dont_use $name
    }
  }
}
set ::env(DONT_USE_CELLS) [lsort -unique $hv_dont_use]
unset_dont_use [get_lib_cells */HB*xp67_ASAP7_75t_R]
