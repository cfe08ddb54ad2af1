# Trellis step pins

source [file join [file dirname [info script]] macro_util.tcl]

set block [ord::get_db_block]
set die [$block getDieArea]
set tech [ord::get_db_tech]

# The metrics and survivors leave at the right edge at exactly the heights
# where they enter at the left, four M4 tracks apart. The engine sets its
# steps side by side and mirrors every other row, so each wire of the chain
# runs straight across the channel to the next step.
set chain_in {}
set chain_out {}
foreach bus {pm survivor} width {44 192} {
  for { set bit 0 } { $bit < $width } { incr bit } {
    lappend chain_in ${bus}_in\[$bit\]
    lappend chain_out ${bus}_out\[$bit\]
  }
}
foreach name [concat $chain_in $chain_out] {
  if { [$block findBTerm $name] eq "NULL" } {
    error "mlse_step_pins: no port $name"
  }
}

set dbu [$block getDbUnitsPerMicron]
set track_y [[$block findTrackGrid [$tech findLayer M4]] getGridY]
set stride 4
set span [expr { ([llength $chain_in] - 1) * $stride }]
set pitch [expr { [lindex $track_y 1] - [lindex $track_y 0] }]
set height [expr { [$die yMax] - [$die yMin] }]
set first 0
while { [lindex $track_y $first] < [$die yMin] + ($height - $span * $pitch) / 2 } {
  incr first
}
if { [lindex $track_y [expr { $first + $span }]] eq "" ||
     [lindex $track_y [expr { $first + $span }]] > [$die yMax] - $dbu } {
  error "mlse_step_pins: [llength $chain_in] chain pins do not fit the edge"
}
foreach pin_in $chain_in pin_out $chain_out {
  set y [expr { [lindex $track_y $first] / double($dbu) }]
  place_pin -pin_name $pin_in -layer M4 -force_to_die_boundary \
    -location [list [expr { [$die xMin] / double($dbu) }] $y]
  place_pin -pin_name $pin_out -layer M4 -force_to_die_boundary \
    -location [list [expr { [$die xMax] / double($dbu) }] $y]
  incr first $stride
}

# Clock at the middle of the bottom edge, the rest of the inputs along the top
hrx_clock_pin_bottom_middle
set_io_pin_constraint -region top:* \
  -pin_names {sample_early* target_early* live_early nrz_early nrz}
