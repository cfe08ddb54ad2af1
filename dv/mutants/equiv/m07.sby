# M07: EYE -> LOCKED on a cleared eye_en without state_change.
# Run from the repository root through dv/mutants/equiv/run_equiv.py M07,
# which writes the mutated hrx_seq_mutant.sv into the work directory.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DMUTANT_M07 hrx_pkg.sv hrx_sync.sv hrx_cfg_copy.sv hrx_seq.sv hrx_seq_mutant.sv hrx_seq_miter.sv --top hrx_seq_miter
prep -top hrx_seq_miter
async2sync
dffunmap

[files]
rtl/common/hrx_pkg.sv
rtl/common/hrx_sync.sv
rtl/common/hrx_cfg_copy.sv
rtl/seq/hrx_seq.sv
dv/mutants/equiv/hrx_seq_miter.sv
