`verilator_config
// Package constants are shared by both builds and by later units, so some go unused in a given build.
lint_off -rule UNUSEDPARAM -file "*/rtl/common/hrx_pkg.sv"
