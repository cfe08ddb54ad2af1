# FFE control pins at the middle of the bottom edge

# Left to the pin placer, the reset went to a corner of the core
set pin_x 452.0
foreach pin {clk rst_n tiadc_ffe_side_s1[0] tiadc_ffe_side_s1[1] tiadc_ffe_side_s1[2]
  tiadc_ffe_side_s1[3] tiadc_ffe_side_s1[4] top_ffe_epoch_s0 seq_lane_reload adapt_ffe_swap} {
  place_pin -pin_name $pin -layer M5 -location [list $pin_x 0] -force_to_die_boundary
  set pin_x [expr { $pin_x + 1.0 }]
}

# The tap select drives a copy of the tap word in every group of slices, so
# it belongs near the centre of the grid, but placement pulls it toward its
# 1,108 configuration and tap pins.
# The configuration pins go to the middle of the bottom edge and the bank
# and tap pins to the middle of the top edge, so that the pulls meet near
# the centre, in the wide channel between them.
set config_pins {}
set bank_pins {}
foreach bterm [[ord::get_db_block] getBTerms] {
  set name [$bterm getName]
  if { [regexp {^csr_lane_cfg\[} $name] } {
    lappend config_pins $name
  } elseif { [regexp {^(adapt_ffe_bank|ffe_csr_taps)\[} $name] } {
    lappend bank_pins $name
  }
}
set_io_pin_constraint -pin_names $config_pins -region bottom:340-580
set_io_pin_constraint -pin_names $bank_pins -region top:340-580
