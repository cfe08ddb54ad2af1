# Monitor counters, snapshots, eye-scan accumulators and histogram counts
# saturate at all ones and never wrap. hrx_mon at SYMBOLS 4, every input free
# after a reset in the first cycle, except that HIST_ADDR and HIST_DATA
# requests wait for the answer of a HIST_DATA read as APB makes them. The
# histogram RAMs keep their behavioural arrays and one bin at a free level
# and address is watched. Unbounded by k-induction of depth 14, which spans
# the eleven cycles from the sequencer's eye controls to the accumulators.
# Run from the repository root: sby -f -d <build dir> dv/formal/mon_counters.sby
[options]
mode prove
depth 14

[engines]
smtbmc yices

[script]
read_slang hrx_pkg.sv hrx_mon_pkg.sv hrx_ram_sp.sv hrx_cfg_copy.sv hrx_mon_log_table.sv hrx_mon_sum_tree.sv hrx_mon_counter.sv hrx_mon_hist.sv hrx_mon_snr.sv hrx_mon_prbs.sv hrx_mon_eye.sv hrx_mon.sv mon_counters.sv --top hrx_mon_counters
prep -top hrx_mon_counters
async2sync

[files]
rtl/common/hrx_pkg.sv
rtl/mon/hrx_mon_pkg.sv
rtl/common/hrx_ram_sp.sv
rtl/common/hrx_cfg_copy.sv
rtl/mon/hrx_mon_log_table.sv
rtl/mon/hrx_mon_sum_tree.sv
rtl/mon/hrx_mon_counter.sv
rtl/mon/hrx_mon_hist.sv
rtl/mon/hrx_mon_snr.sv
rtl/mon/hrx_mon_prbs.sv
rtl/mon/hrx_mon_eye.sv
rtl/mon/hrx_mon.sv
dv/formal/mon_counters.sv
