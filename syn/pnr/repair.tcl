# Timing repair without the resizer's default cap of 20 % new buffers
#
# Every input port reaches a flop with a minimum delay of zero, so after the
# clock tree each such flop needs about one tree latency of hold buffering.
# A unit with many input bits (the configuration copies) needs more buffers
# than the default cap allows, and the repair would stop with hold failing.
rename repair_timing_helper orfs_repair_timing_helper

proc repair_timing_helper { args } {
  orfs_repair_timing_helper {*}$args -max_buffer_percent 100
}
