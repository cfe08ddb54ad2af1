# Active configuration never changes while a commit is in flight, so every
# block runs end to end under one bank. hrx_csr with a lane model of
# LANE_LAT stages (HRX_LANE_LAT), proved by k-induction at depth 8.
# Run from the repository root: sby -f -d <build dir> dv/formal/one_bank.sby

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang hrx_pkg.sv hrx_mon_pkg.sv hrx_sync.sv hrx_reset_sync.sv hrx_csr_shadow.sv hrx_csr.sv one_bank.sv --top hrx_csr_one_bank
prep -top hrx_csr_one_bank
async2sync
dffunmap

[files]
rtl/common/hrx_pkg.sv
rtl/mon/hrx_mon_pkg.sv
rtl/common/hrx_sync.sv
rtl/common/hrx_reset_sync.sv
rtl/csr/hrx_csr_shadow.sv
rtl/csr/hrx_csr.sv
dv/formal/one_bank.sv
