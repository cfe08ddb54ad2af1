# Engine clock at the middle of the bottom edge

set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]

# The clock tree's root sits at the middle of the steps, and the other ports
# are left to the pin placer, which puts them beside the steps they serve.
set track_x [[$block findTrackGrid [[ord::get_db_tech] findLayer M5]] getGridX]
set middle [expr { ([$die xMin] + [$die xMax]) / 2 }]
set clock_x [lindex $track_x 0]
foreach x $track_x {
  if { abs($x - $middle) < abs($clock_x - $middle) } {
    set clock_x $x
  }
}
place_pin -pin_name clk -layer M5 -force_to_die_boundary \
  -location [list [expr { $clock_x / double($dbu) }] [expr { [$die yMin] / double($dbu) }]]
