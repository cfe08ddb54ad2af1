# Elaboration check: no latch, logic loop, undriven or multiply driven net
# The decision prefix of the 144-symbol early DFE unrolls past the default loop limit.
set size $::env(HRX_SIZE)
yosys read_slang --unroll-limit=100000 -f rtl/hrx_${size}.f --top hrx_top
yosys hierarchy -check -top hrx_top
yosys proc
yosys opt_clean
# No unit instantiates the clock-gate wrapper yet, so every latch is a fault.
# read_slang flattens the design, so once the gate is used this check counts its latches.
yosys select -assert-none t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u
yosys check -assert
