# Early DFE macros in a grid of symbol tiles

source [file join [file dirname [info script]] macro_util.tcl]

set channel 6.0
set cell_gap 2.0
set columns 12

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Macros by symbol and level
set slicers [dict create]
set cells [dict create]
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] ne "BLOCK" } {
    continue
  }
  incr macro_count
  set name [string map {\\ {}} [$inst getName]]
  switch [$master getName] {
    hrx_mlse_slicer {
      if { ![regexp {g_symbol\[(\d+)\]\.u_slicer$} $name -> symbol] } {
        error "mlse_dfe_macros: unexpected slicer $name"
      }
      dict set slicers $symbol $inst
      set slicer_master $master
    }
    hrx_mlse_dfe_cell {
      if { ![regexp {g_level\[(\d+)\]\.g_symbol\[(\d+)\]\.g_cell\.u_cell$} $name -> level symbol] } {
        error "mlse_dfe_macros: unexpected prefix cell $name"
      }
      dict set cells $symbol,$level $inst
      set cell_master $master
    }
    default {
      error "mlse_dfe_macros: unexpected macro $name ([$master getName])"
    }
  }
}
if { $macro_count != [dict size $slicers] + [dict size $cells] } {
  error "mlse_dfe_macros: two macros share a name"
}

# Tile size in database units
set channel [expr { round($channel * $dbu) }]
set cell_gap [expr { round($cell_gap * $dbu) }]
set slicer_width [$slicer_master getWidth]
set slicer_height [$slicer_master getHeight]
set cell_width [$cell_master getWidth]
set cell_height [$cell_master getHeight]
set cells_width [expr { 2 * $cell_width + $cell_gap }]
set cells_height [expr { 4 * $cell_height + 3 * $cell_gap }]
set tile_width [expr { $slicer_width + $channel + $cells_width + $channel }]
set tile_height [expr { max($slicer_height, $cells_height) + $channel }]

set symbols [dict size $slicers]
set rows [expr { ($symbols + $columns - 1) / $columns }]
set grid_width [expr { $columns * $tile_width + $channel }]
set grid_height [expr { $rows * $tile_height + $channel }]
lassign [hrx_center_grid mlse_dfe_macros $grid_width $grid_height] grid_x grid_y
incr grid_x $channel
incr grid_y $channel

# A tile holds the slicer and, to its right, the prefix cells of one symbol,
# levels 0 to 3 going up and 4 to 7 coming down. The rows of tiles run in a
# serpentine, so symbol k stays next to symbol k - 1 where a row turns.
set placed 0
dict for {symbol slicer} $slicers {
  set row [expr { $symbol / $columns }]
  set position [expr { $symbol % $columns }]
  set column [expr { $row % 2 == 0 ? $position : $columns - 1 - $position }]
  set tile_x [expr { $grid_x + $column * $tile_width }]
  set tile_y [expr { $grid_y + $row * $tile_height }]
  set content_height [expr { $tile_height - $channel }]

  hrx_place_on_sites $slicer $tile_x [expr { $tile_y + ($content_height - $slicer_height) / 2 }]
  incr placed

  set cells_x [expr { $tile_x + $slicer_width + $channel }]
  set cells_y [expr { $tile_y + ($content_height - $cells_height) / 2 }]
  for { set level 0 } { $level < 8 } { incr level } {
    if { ![dict exists $cells $symbol,$level] } {
      continue
    }
    set cell_column [expr { $level / 4 }]
    set cell_row [expr { $cell_column == 0 ? $level % 4 : 3 - $level % 4 }]
    hrx_place_on_sites [dict get $cells $symbol,$level] \
      [expr { $cells_x + $cell_column * ($cell_width + $cell_gap) }] \
      [expr { $cells_y + $cell_row * ($cell_height + $cell_gap) }]
    incr placed
  }
}

if { $placed != $macro_count } {
  error "mlse_dfe_macros: placed $placed of $macro_count macros"
}
puts [format "mlse_dfe_macros: %d macros in %d x %d tiles of %.2f x %.2f um, grid %.2f x %.2f um" \
  $placed $columns $rows [expr { $tile_width / double($dbu) }] \
  [expr { $tile_height / double($dbu) }] [expr { $grid_width / double($dbu) }] \
  [expr { $grid_height / double($dbu) }]]
