# Adaptive integrators saturate and never wrap, seen on unit ports: hrx_lf
# freq (SYMBOLS 16), hrx_lvl targets (SYMBOLS 4), hrx_tiadc trims (SYMBOLS 4,
# ADC_SLICES 4) and hrx_adapt taps (SYMBOLS 8). One bounded model check per
# unit from reset, each to the depth given below, which reaches and holds
# every rail (run from the repository root).
[tasks]
lf
lvl
tiadc
adapt

[options]
mode bmc
lf: depth 8
lvl: depth 16
tiadc: depth 28
adapt: depth 16

[engines]
abc bmc3

[script]
lf: read_slang hrx_pkg.sv hrx_cfg_copy.sv hrx_lf_fd.sv hrx_lf_ppm.sv hrx_lf.sv saturation.sv --top saturation_lf
lf: prep -top saturation_lf
lvl: read_slang hrx_pkg.sv hrx_cfg_copy.sv hrx_lvl_error.sv hrx_lvl_sign_sum.sv hrx_lvl_near.sv hrx_lvl.sv saturation.sv --top saturation_lvl
lvl: prep -top saturation_lvl
tiadc: read_slang hrx_pkg.sv hrx_cfg_copy.sv hrx_tiadc.sv saturation.sv --top saturation_tiadc
tiadc: prep -top saturation_tiadc
adapt: read_slang hrx_pkg.sv hrx_cfg_copy.sv hrx_adapt.sv saturation.sv --top saturation_adapt
adapt: prep -top saturation_adapt
async2sync

[files]
rtl/common/hrx_pkg.sv
rtl/common/hrx_cfg_copy.sv
rtl/lf/hrx_lf_fd.sv
rtl/lf/hrx_lf_ppm.sv
rtl/lf/hrx_lf.sv
rtl/lvl/hrx_lvl_error.sv
rtl/lvl/hrx_lvl_sign_sum.sv
rtl/lvl/hrx_lvl_near.sv
rtl/lvl/hrx_lvl.sv
rtl/tiadc/hrx_tiadc.sv
rtl/adapt/hrx_adapt.sv
dv/formal/saturation.sv
