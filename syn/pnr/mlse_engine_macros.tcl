# Trellis steps in chain order

source [file join [file dirname [info script]] macro_util.tcl]

set channel 20.0
set columns 7

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Steps by index
set steps [dict create]
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] ne "BLOCK" } {
    continue
  }
  incr macro_count
  set name [string map {\\ {}} [$inst getName]]
  if { [$master getName] ne "hrx_mlse_step" ||
       ![regexp {^g_step\[(\d+)\]\.u_step$} $name -> step] } {
    error "mlse_engine_macros: unexpected macro $name ([$master getName])"
  }
  dict set steps $step $inst
  set step_master $master
}
if { $macro_count != [dict size $steps] } {
  error "mlse_engine_macros: two macros share a name"
}
for { set step 0 } { $step < $macro_count } { incr step } {
  if { ![dict exists $steps $step] } {
    error "mlse_engine_macros: no step $step among $macro_count macros"
  }
}

# Grid size in database units
set channel [expr { round($channel * $dbu) }]
set step_width [$step_master getWidth]
set step_height [$step_master getHeight]
set pitch_x [expr { $step_width + $channel }]
set pitch_y [expr { $step_height + $channel }]
set rows [expr { ($macro_count + $columns - 1) / $columns }]
set grid_width [expr { $columns * $pitch_x + $channel }]
set grid_height [expr { $rows * $pitch_y + $channel }]
lassign [hrx_center_grid mlse_engine_macros $grid_width $grid_height] grid_x grid_y
incr grid_x $channel
incr grid_y $channel

# Track offset of the step's pins on each layer, as its abstract has them
proc pin_offset { master layer_name axis } {
  foreach mterm [$master getMTerms] {
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if { [[$box getTechLayer] getName] eq $layer_name } {
          return [expr { $axis eq "x" ? ([$box xMin] + [$box xMax]) / 2 :
                         ([$box yMin] + [$box yMax]) / 2 }]
        }
      }
    }
  }
  error "mlse_engine_macros: [$master getName] has no pin on $layer_name"
}

proc track_grid { layer_name axis } {
  set tracks [[ord::get_db_block] findTrackGrid [[ord::get_db_tech] findLayer $layer_name]]
  set grid [expr { $axis eq "x" ? [$tracks getGridX] : [$tracks getGridY] }]
  return [list [lindex $grid 0] [expr { [lindex $grid 1] - [lindex $grid 0] }]]
}

# Moves an origin up to the next position that puts a pin at offset on a track
proc snap { origin offset tracks } {
  lassign $tracks first pitch
  set miss [expr { ($origin + $offset - $first) % $pitch }]
  return [expr { $miss == 0 ? $origin : $origin + $pitch - $miss }]
}

set edge_offset [pin_offset $step_master M4 y]
set top_offset [pin_offset $step_master M5 x]
set tracks_y [track_grid M4 y]
set tracks_x [track_grid M5 x]

# Rows run in a serpentine from the bottom left, every other row mirrored, so
# each step's metric outputs at its right edge (left when mirrored) face the
# next step's inputs. Where a row turns, the next step sits above the last
# one. Origins are snapped so that the pins of the step, mirrored or not, lie
# on the parent's M4 and M5 tracks. The macro placer that runs next leaves
# fixed macros where they are.
dict for {step inst} $steps {
  set row [expr { $step / $columns }]
  set position [expr { $step % $columns }]
  set mirrored [expr { $row % 2 == 1 }]
  set column [expr { $mirrored ? $columns - 1 - $position : $position }]
  set x [expr { $grid_x + $column * $pitch_x }]
  set y [expr { $grid_y + $row * $pitch_y }]
  set x_offset [expr { $mirrored ? $step_width - $top_offset : $top_offset }]
  $inst setOrient [expr { $mirrored ? "MY" : "R0" }]
  $inst setLocation [snap $x $x_offset $tracks_x] [snap $y $edge_offset $tracks_y]
  $inst setPlacementStatus FIRM
}

puts [format "mlse_engine_macros: %d steps in %d rows of %d, pitch %.2f x %.2f um, grid %.2f x %.2f um" \
  $macro_count $rows $columns [expr { $pitch_x / double($dbu) }] \
  [expr { $pitch_y / double($dbu) }] [expr { $grid_width / double($dbu) }] \
  [expr { $grid_height / double($dbu) }]]
