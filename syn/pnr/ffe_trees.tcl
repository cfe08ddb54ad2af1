# Buffer trees for the FFE's high-fanout nets

# The flow sources this file inside a procedure, hence the global names
set ::tree_fanout 8
set ::tree_buffer BUFx12f_ASAP7_75t_R
set ::tree_min_loads 33
set ::tree_dbu [[ord::get_db_block] getDbUnitsPerMicron]

# Pin centre in microns
proc tree_pin_xy { pin } {
  set box [[sta::sta_to_db_pin $pin] getBBox]
  return [list [expr { ([$box xMin] + [$box xMax]) / 2.0 / $::tree_dbu }] \
    [expr { ([$box yMin] + [$box yMax]) / 2.0 / $::tree_dbu }]]
}

# Groups of at most tree_fanout loads, each {pin x y}, cut along the longer
# side of their bounding box
proc tree_groups { loads } {
  set count [llength $loads]
  set groups [expr { ($count + $::tree_fanout - 1) / $::tree_fanout }]
  if { $groups <= 1 } {
    return [list $loads]
  }
  set xs [lmap load $loads { lindex $load 1 }]
  set ys [lmap load $loads { lindex $load 2 }]
  set width [expr { [tcl::mathfunc::max {*}$xs] - [tcl::mathfunc::min {*}$xs] }]
  set height [expr { [tcl::mathfunc::max {*}$ys] - [tcl::mathfunc::min {*}$ys] }]
  set key [expr { $width >= $height ? 1 : 2 }]
  set sorted [lsort -real -index $key $loads]
  set first [expr { round(double($count) * ($groups / 2) / $groups) }]
  return [concat [tree_groups [lrange $sorted 0 [expr { $first - 1 }]]] \
    [tree_groups [lrange $sorted $first end]]]
}

proc tree_loads { net } {
  set loads {}
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == input"] {
    lappend loads [concat [list $pin] [tree_pin_xy $pin]]
  }
  return $loads
}

# The reset reaches all 144 slices and every flop. The resizer buffers such a
# net along one Steiner tree, which gave chains of 30 to 40 buffers across the
# core, so we split the loads by location into groups of at most eight, put a
# buffer at the middle of each group and repeat until the driver sees eight
# loads. The trees go in before global placement, which then pulls each
# driver toward the middle of its tree rather than toward its other pins.
proc build_tree { net } {
  set buffers 0
  set loads [tree_loads $net]
  while { [llength $loads] > $::tree_fanout } {
    foreach group [tree_groups $loads] {
      set pins [lmap load $group { lindex $load 0 }]
      set x [expr { [tcl::mathop::+ {*}[lmap load $group { lindex $load 1 }]] / [llength $group] }]
      set y [expr { [tcl::mathop::+ {*}[lmap load $group { lindex $load 2 }]] / [llength $group] }]
      insert_buffer -buffer_cell $::tree_buffer -net $net -load_pins $pins \
        -location [list $x $y] -buffer_name tree
      incr buffers
    }
    set loads [tree_loads $net]
  }
  return $buffers
}

# Synthesis buffers would hide part of a net's loads from its tree
remove_buffers

# A tap bit reaches the slices of its group only (TAP_GROUP in hrx_ffe), which
# is below tree_min_loads, so the resizer buffers it like any other net
set clock_net [get_full_name [get_nets clk]]
set tree_nets 0
set tree_buffers 0
foreach net [get_nets *] {
  if { [llength [get_pins -quiet -of_objects $net -filter "direction == input"]] < $::tree_min_loads } {
    continue
  }
  if { [get_full_name $net] eq $clock_net } {
    continue
  }
  incr tree_buffers [build_tree $net]
  incr tree_nets
}
puts "ffe_trees: $tree_buffers buffers on $tree_nets nets"
