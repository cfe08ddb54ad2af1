# Elaboration check: no unintended latch, logic loop, undriven or multiply driven net
yosys -import
set size $::env(HRX_SIZE)
read_slang -f rtl/hrx_${size}.f --top hrx_top
hierarchy -check -top hrx_top
yosys proc
opt_clean
# The clock-gate wrapper holds the one intended latch
select -assert-none {*/t:$dlatch */t:$adlatch */t:$dlatchsr} hrx_clock_gate/* %d
check -assert
