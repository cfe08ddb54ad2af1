# FFE slices in a grid of six blocks

source [file join [file dirname [info script]] macro_util.tcl]

set channel 16.0
set center_channel 32.0
set block_columns 4
set block_rows 6

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Slices by symbol
set slices [dict create]
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] ne "BLOCK" } {
    continue
  }
  incr macro_count
  set name [string map {\\ {}} [$inst getName]]
  if { [$master getName] ne "hrx_ffe_slice" ||
       ![regexp {^g_slice\[(\d+)\]\.u_slice$} $name -> symbol] } {
    error "ffe_macros: unexpected macro $name ([$master getName])"
  }
  dict set slices $symbol $inst
  set slice_master $master
}
set symbols [dict size $slices]
set per_block [expr { $block_columns * $block_rows }]
if { $macro_count != $symbols || $symbols != 6 * $per_block } {
  error "ffe_macros: expected [expr { 6 * $per_block }] slices, found $symbols of $macro_count macros"
}

# Grid size in database units, with a wider channel through the middle in
# each direction for the tap select and the root of the reset
set channel [expr { round($channel * $dbu) }]
set center_channel [expr { round($center_channel * $dbu) }]
set width [$slice_master getWidth]
set height [$slice_master getHeight]
set columns [expr { 3 * $block_columns }]
set rows [expr { 2 * $block_rows }]
set grid_width [expr { $columns * $width + ($columns + 1) * $channel - $channel + $center_channel }]
set grid_height [expr { $rows * $height + ($rows + 1) * $channel - $channel + $center_channel }]
lassign [hrx_center_grid ffe_macros $grid_width $grid_height] grid_x grid_y

proc slot_origin { index size count } {
  set offset [expr { $::channel + $index * ($size + $::channel) }]
  if { $index >= $count / 2 } {
    incr offset [expr { $::center_channel - $::channel }]
  }
  return $offset
}

# Symbols follow one unbroken path, so that the 24 slices that share a sample
# sit in one block or in two that touch. The blocks run left to right along
# the bottom and back along the top, and inside a block the path snakes
# column by column, each column continuing where the last one ended.
set placed 0
dict for {symbol slice} $slices {
  set block_index [expr { $symbol / $per_block }]
  set step [expr { $symbol % $per_block }]
  set upper [expr { $block_index >= 3 }]
  set block_x [expr { $upper ? 5 - $block_index : $block_index }]
  set step_column [expr { $step / $block_rows }]
  set step_row [expr { $step % $block_rows }]
  if { $upper } {
    set column [expr { $block_columns - 1 - $step_column }]
    set row [expr { $step_column % 2 == 0 ? $step_row : $block_rows - 1 - $step_row }]
  } else {
    set column $step_column
    set row [expr { $step_column % 2 == 0 ? $block_rows - 1 - $step_row : $step_row }]
  }
  set grid_column [expr { $block_x * $block_columns + $column }]
  set grid_row [expr { $upper * $block_rows + $row }]
  hrx_place_on_sites $slice \
    [expr { $grid_x + [slot_origin $grid_column $width $columns] }] \
    [expr { $grid_y + [slot_origin $grid_row $height $rows] }]
  incr placed
}

if { $placed != $macro_count } {
  error "ffe_macros: placed $placed of $macro_count macros"
}
puts [format "ffe_macros: %d slices in %d x %d, grid %.2f x %.2f um" \
  $placed $columns $rows [expr { $grid_width / double($dbu) }] \
  [expr { $grid_height / double($dbu) }]]
