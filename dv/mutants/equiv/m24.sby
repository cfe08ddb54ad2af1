# M24: lvl_update_s6 resets to one. Proved at SYMBOLS = 16, the mutated
# reset value does not depend on SYMBOLS.
# Run from the repository root through dv/mutants/equiv/run_equiv.py M24,
# which writes the mutated hrx_lvl_mutant.sv into the work directory.
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang hrx_pkg.sv hrx_cfg_copy.sv hrx_lvl_error.sv hrx_lvl_sign_sum.sv hrx_lvl_near.sv hrx_lvl.sv hrx_lvl_mutant.sv hrx_lvl_miter.sv --top hrx_lvl_miter -G SYMBOLS=16
prep -top hrx_lvl_miter
async2sync
dffunmap

[files]
rtl/common/hrx_pkg.sv
rtl/common/hrx_cfg_copy.sv
rtl/lvl/hrx_lvl_error.sv
rtl/lvl/hrx_lvl_sign_sum.sv
rtl/lvl/hrx_lvl_near.sv
rtl/lvl/hrx_lvl.sv
dv/mutants/equiv/hrx_lvl_miter.sv
