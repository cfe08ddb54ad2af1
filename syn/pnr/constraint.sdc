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
# A unit laid out alone meets flops across its ports that the parent's tree
# clocks about one insertion delay of the unit's own tree after the clock
# pin. HRX_PORT_LATENCY (ps, from syn/pnr/config.mk) is that insertion delay,
# read from a layout of the unit, and becomes the source latency of a
# virtual clock that times every data port, at both corners and alike for
# minimum and maximum delays. The latency is given as source latency,
# because the flow drops a virtual clock's network latency once the tree is
# built. A unit with no figure keeps the ideal clock at its ports.
set port_latency 0
if { [info exists ::env(HRX_PORT_LATENCY)] && $::env(HRX_PORT_LATENCY) ne "" } {
  set port_latency $::env(HRX_PORT_LATENCY)
}
set port_clock clk
if { $port_latency > 0 && [llength [get_ports -quiet clk]] } {
  create_clock -name clk_ports -period $clk_period
  set_clock_latency -source $port_latency [get_clocks clk_ports]
  set port_clock clk_ports
}

set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.2}] -clock $port_clock $data_inputs
set_input_delay -min 0 -clock $port_clock $data_inputs
set_output_delay -max [expr {$clk_period * 0.2}] -clock $port_clock [all_outputs]
set_output_delay -min 0 -clock $port_clock [all_outputs]
