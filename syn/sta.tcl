# Pre-placement timing of one unit at the slow corner
set top $::env(HRX_TOP)
set out $::env(HRX_OUT)

foreach lib [concat $::env(HRX_LIBS) $::env(HRX_DFF_LIB) $::env(HRX_MACRO_LIBS)] {
  read_liberty $lib
}
# Units below this one are linked through their timing models
foreach model [glob -nocomplain $out/../*/model.lib] {
  if {[file normalize [file dirname $model]] ne [file normalize $out]} {
    read_liberty $model
  }
}
read_verilog $out/netlist.v
link_design $top

# Buffer trees into other units
# Abc sees the pins of a contained unit as one output each, so a net that
# feeds many instances (the FFE taps reach 144 slices) arrives unbuffered.
# We build the tree that placement would, from BUFx4 with at most eight loads
# each, so such nets are timed as buffered rather than as one huge load.
set buffer_count 0
proc buffer_net {net loads} {
  global buffer_count
  set fanout 8
  while {[llength $loads] > $fanout} {
    set next {}
    for {set first 0} {$first < [llength $loads]} {incr first $fanout} {
      set name hrx_tree_[incr buffer_count]
      set buffer [make_instance $name BUFx4_ASAP7_75t_R]
      set leaf [make_net ${name}_y]
      connect_pin $leaf [get_pins $name/Y]
      foreach pin [lrange $loads $first [expr {$first + $fanout - 1}]] {
        disconnect_pin $net $pin
        connect_pin $leaf $pin
      }
      connect_pin $net [get_pins $name/A]
      lappend next [get_pins $name/A]
    }
    set loads $next
  }
}

# Net names hold brackets, which get_nets would take as a pattern, so the
# nets are kept as objects.
set unit_loads [dict create]
foreach cell [get_cells -quiet -filter "ref_name =~ hrx_*" *] {
  foreach pin [get_pins -quiet -of_objects $cell -filter "direction == input"] {
    set net [get_nets -quiet -of_objects $pin]
    if {$net ne "" && ![string match {*clk} [get_full_name $net]]
        && ![string match {*rst_n} [get_full_name $net]]} {
      dict lappend unit_loads $net $pin
    }
  }
}
dict for {net loads} $unit_loads {
  if {[llength $loads] > 8} {
    buffer_net $net $loads
  }
}

# Clock and boundary
# Unit ports are registered on the far side, so inputs arrive at the clock edge
# and outputs are due at the next one. The resets (every port named *rst_n)
# have no buffer tree before placement, so they are false paths here and the
# recovery and removal checks are off. Only data pins are timed.
# A unit without a clock port (a combinational slice) gets a virtual clock,
# so its input-to-output paths are timed and its model has combinational arcs.
set clock_port [get_ports -quiet clk]
create_clock -name clk -period $::env(HRX_PERIOD) $clock_port
set reset_ports [get_ports -quiet *rst_n]
set data_inputs [delete_from_list [all_inputs] [concat $clock_port $reset_ports]]
set_input_delay 0 -clock clk $data_inputs
set_output_delay 0 -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
set sta_recovery_removal_checks_enabled 0

report_checks -path_delay max -fields {fanout cap slew} -digits 1 > $out/timing.txt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format end -digits 1 > $out/endpoints.txt

# Timing model for the units above this one
write_timing_model -library_name ${top}_model $out/model.lib

# Summary lines for the report
# One path comes back per group (the gated clock is a group of its own), so
# we sort them to get the worst.
set path [lindex [find_timing_paths -path_delay max -sort_by_slack] 0]
set fd [open $out/sta.txt w]
puts $fd "slack [get_property $path slack]"
puts $fd "startpoint [get_full_name [get_property $path startpoint]]"
puts $fd "endpoint [get_full_name [get_property $path endpoint]]"
puts $fd "tns [total_negative_slack -max]"
close $fd
