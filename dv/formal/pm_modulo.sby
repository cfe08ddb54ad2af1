# Modulo path metrics of the Viterbi trellis step. From any metrics within
# the largest branch metric (508) of the smallest and any branch metrics, the
# tournament of hrx_mlse_acs picks the true minimum with the lowest state on
# ties, the new metrics stay within 508 of each other, and hrx_mlse_bm never
# gives more than 508. The harness is combinational apart from a counter that
# checks one state per cycle, so a run of depth 4 reaches every state of the
# counter and the check is complete. Run from the repository root:
# sby -f -d <build dir> dv/formal/pm_modulo.sby
[options]
mode bmc
depth 4

[engines]
smtbmc yices

[script]
read_slang hrx_pkg.sv hrx_mlse_argmin.sv hrx_mlse_bm.sv hrx_mlse_acs.sv pm_modulo.sv --top hrx_mlse_pm_modulo
prep -top hrx_mlse_pm_modulo

[files]
rtl/common/hrx_pkg.sv
rtl/mlse/hrx_mlse_argmin.sv
rtl/mlse/hrx_mlse_bm.sv
rtl/mlse/hrx_mlse_acs.sv
dv/formal/pm_modulo.sv
