`verilator_config
// Only the design's lines and branches are counted. The cover properties of
// the checkers are kept, because coverage_off leaves user coverage alone.
coverage_off -file "rtl/*/hrx_*_checker.sv"
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
