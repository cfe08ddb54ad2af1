# Steps shared by the macro placement and pin scripts

# Lower left corner of a grid centred in the core, in database units. Stops
# with the sizes when the grid does not fit, for example after an abstract
# has grown.
proc hrx_center_grid { label grid_width grid_height } {
  set block [ord::get_db_block]
  set core [$block getCoreArea]
  set dbu [$block getDbUnitsPerMicron]
  set core_width [expr { [$core xMax] - [$core xMin] }]
  set core_height [expr { [$core yMax] - [$core yMin] }]
  if { $grid_width > $core_width || $grid_height > $core_height } {
    error [format "%s: the grid needs %.2f x %.2f um, the core is %.2f x %.2f um" $label \
      [expr { $grid_width / double($dbu) }] [expr { $grid_height / double($dbu) }] \
      [expr { $core_width / double($dbu) }] [expr { $core_height / double($dbu) }]]
  }
  return [list [expr { [$core xMin] + ($core_width - $grid_width) / 2 }] \
    [expr { [$core yMin] + ($core_height - $grid_height) / 2 }]]
}

# Fixed macro at an origin snapped down to the site grid, so that the rows
# are cut cleanly. The macro placer that runs next leaves fixed macros where
# they are.
proc hrx_place_on_sites { inst x y } {
  set block [ord::get_db_block]
  set core [$block getCoreArea]
  set site [[lindex [$block getRows] 0] getSite]
  set site_width [$site getWidth]
  set row_height [$site getHeight]
  set x [expr { [$core xMin] + ($x - [$core xMin]) / $site_width * $site_width }]
  set y [expr { [$core yMin] + ($y - [$core yMin]) / $row_height * $row_height }]
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
}

# Clock pin on the M5 track nearest the middle of the bottom edge
proc hrx_clock_pin_bottom_middle {} {
  set block [ord::get_db_block]
  set die [$block getDieArea]
  set dbu [$block getDbUnitsPerMicron]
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
}

# Fixed macro at an origin snapped down so that its signal pins on M5 lie on
# the block's vertical M5 tracks and those on M4 on its horizontal M4 tracks.
# The site grid is not kept, and the rows are cut at the macro's halo instead.
proc hrx_place_on_tracks { inst x y } {
  set tech [ord::get_db_tech]
  set master [$inst getMaster]
  set x [hrx_track_snap $master [$tech findLayer M5] x $x]
  set y [hrx_track_snap $master [$tech findLayer M4] y $y]
  $inst setOrient R0
  $inst setLocation $x $y
  $inst setPlacementStatus FIRM
}

# Largest origin coordinate at or below value that puts the master's signal
# pins on a layer onto the layer's tracks, x for vertical tracks and y for
# horizontal ones. A master without such pins keeps value, and one whose
# pins sit at different phases of the track pitch stops the script.
proc hrx_track_snap { master layer axis value } {
  set block [ord::get_db_block]
  set grid [$block findTrackGrid $layer]
  if { $axis eq "x" } {
    set lines [$grid getGridX]
  } else {
    set lines [$grid getGridY]
  }
  if { [llength $lines] < 2 } {
    error "hrx_track_snap: no $axis tracks on [$layer getName]"
  }
  set origin [lindex $lines 0]
  set pitch [expr { [lindex $lines 1] - $origin }]
  set phase ""
  foreach mterm [$master getMTerms] {
    if { [$mterm getSigType] in {POWER GROUND} } {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set box_layer [$box getTechLayer]
        if { $box_layer eq "NULL" || [$box_layer getName] ne [$layer getName] } {
          continue
        }
        if { $axis eq "x" } {
          set center [expr { ([$box xMin] + [$box xMax]) / 2 }]
        } else {
          set center [expr { ([$box yMin] + [$box yMax]) / 2 }]
        }
        set pin_phase [expr { $center % $pitch }]
        if { $phase eq "" } {
          set phase $pin_phase
        } elseif { $pin_phase != $phase } {
          error "hrx_track_snap: pins of [$master getName] on [$layer getName] are off one track pitch"
        }
      }
    }
  }
  if { $phase eq "" } {
    return $value
  }
  return [expr { $value - ($value + $phase - $origin) % $pitch }]
}
