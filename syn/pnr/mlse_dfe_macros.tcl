# Early DFE groups in a grid of tiles, in symbol order

source [file join [file dirname [info script]] macro_util.tcl]

set channel 10.0

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Groups by index
set groups [dict create]
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] ne "BLOCK" } {
    continue
  }
  incr macro_count
  set name [string map {\\ {}} [$inst getName]]
  if { [$master getName] ne "hrx_mlse_dfe_group" ||
       ![regexp {g_group\[(\d+)\]\.u_group$} $name -> group] } {
    error "mlse_dfe_macros: unexpected macro $name ([$master getName])"
  }
  dict set groups $group $inst
  set group_master $master
}
if { $macro_count == 0 || $macro_count != [dict size $groups] } {
  error "mlse_dfe_macros: found $macro_count macros, [dict size $groups] groups by name"
}

# Square grid, the channels holding the prefix across groups, the
# resolution and the registers of the DFE's own level
set channel [expr { round($channel * $dbu) }]
set tile_width [expr { [$group_master getWidth] + $channel }]
set tile_height [expr { [$group_master getHeight] + $channel }]
set count [dict size $groups]
set columns [expr { int(ceil(sqrt($count))) }]
set rows [expr { ($count + $columns - 1) / $columns }]
set grid_width [expr { $columns * $tile_width + $channel }]
set grid_height [expr { $rows * $tile_height + $channel }]
lassign [hrx_center_grid mlse_dfe_macros $grid_width $grid_height] grid_x grid_y
incr grid_x $channel
incr grid_y $channel

# The rows run in a serpentine, so group g stays next to group g - 1 where a
# row turns. The pins go onto the tracks of their layers, because with the
# origins on the site grid 223 pins of the earlier macros had no access point.
dict for {group inst} $groups {
  set row [expr { $group / $columns }]
  set position [expr { $group % $columns }]
  set column [expr { $row % 2 == 0 ? $position : $columns - 1 - $position }]
  hrx_place_on_tracks $inst [expr { $grid_x + $column * $tile_width }] \
    [expr { $grid_y + $row * $tile_height }]
}

puts [format "mlse_dfe_macros: %d groups in %d x %d tiles of %.2f x %.2f um, grid %.2f x %.2f um" \
  $count $columns $rows [expr { $tile_width / double($dbu) }] \
  [expr { $tile_height / double($dbu) }] [expr { $grid_width / double($dbu) }] \
  [expr { $grid_height / double($dbu) }]]
