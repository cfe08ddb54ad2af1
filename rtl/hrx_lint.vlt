`verilator_config
// Package constants are shared by both builds and by later units, so some go unused in a given build.
lint_off -rule UNUSEDPARAM -file "*rtl/common/hrx_pkg.sv"
// Every unit takes the whole active configuration and sequencer command structs and keeps the fields it uses.
lint_off -rule UNUSEDSIGNAL -file "*rtl/*" -match "*'csr_lane_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/*" -match "*'seq_lane_ctrl'*"
