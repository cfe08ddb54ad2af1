# 384 MHz, with separate maximum and minimum delays on every data port
set clk_period 2604

# The DFE slicer and prefix cell hold no register and have no clock port, so
# their ports are timed against a virtual clock of the same period.
if { [llength [get_ports -quiet clk]] } {
  create_clock -name clk -period $clk_period [get_ports clk]
} else {
  create_clock -name clk -period $clk_period
}

set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.2}] -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -max [expr {$clk_period * 0.2}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
