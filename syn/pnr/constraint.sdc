# 384 MHz, with separate maximum and minimum delays on every data port
set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {$clk_period * 0.2}] -clock clk $data_inputs
set_input_delay -min 0 -clock clk $data_inputs
set_output_delay -max [expr {$clk_period * 0.2}] -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
