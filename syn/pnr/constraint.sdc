# 384 MHz, with separate maximum and minimum delays on every data port
set clk_period 2604

# The DFE slicer and prefix cell hold no register and have no clock port, so
# their ports are timed against a virtual clock of the same period.
if { [llength [get_ports -quiet clk]] } {
  create_clock -name clk -period $clk_period [get_ports clk]
} else {
  create_clock -name clk -period $clk_period
}

# Port budget from the parent's clock
#
# A unit laid out alone meets flops across its ports that its parent clocks
# about one insertion delay of the unit's own tree after the clock pin. With
# HRX_PORT_BUDGET set to tree, every data port is timed from the clock's
# arrival at one flop of the unit (the first by name), so both delays of
# every port follow the unit's own tree at each corner once it is built, and
# stay ideal before. Other units keep the ideal clock at their ports.
set port_reference {}
if { [info exists ::env(HRX_PORT_BUDGET)] && $::env(HRX_PORT_BUDGET) eq "tree" } {
  set clock_pins {}
  foreach pin [all_registers -clock_pins] {
    lappend clock_pins [get_full_name $pin]
  }
  if { [llength $clock_pins] } {
    set port_reference [list -reference_pin [get_pins [lindex [lsort $clock_pins] 0]]]
  }
}

set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.2}] -clock clk {*}$port_reference $data_inputs
set_input_delay -min 0 -clock clk {*}$port_reference $data_inputs
set_output_delay -max [expr {$clk_period * 0.2}] -clock clk {*}$port_reference [all_outputs]
set_output_delay -min 0 -clock clk {*}$port_reference [all_outputs]
