# PI code slew and modulo-128 wrap of hrx_lf, every input free, unbounded (run from the repository root)
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL hrx_pkg.sv hrx_cfg_copy.sv hrx_lf_fd.sv hrx_lf_ppm.sv hrx_lf.sv --top hrx_lf
prep -top hrx_lf
async2sync

[files]
rtl/common/hrx_pkg.sv
rtl/common/hrx_cfg_copy.sv
rtl/lf/hrx_lf_fd.sv
rtl/lf/hrx_lf_ppm.sv
rtl/lf/hrx_lf.sv
