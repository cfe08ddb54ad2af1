# Elaboration check: no latch, logic loop, undriven or multiply driven net
# The decision prefix of the 144-symbol early DFE unrolls past the default loop limit.
set size $::env(HRX_SIZE)
yosys read_slang --unroll-limit=100000 -f rtl/hrx_${size}.f --top hrx_top
yosys hierarchy -check -top hrx_top
yosys proc
yosys opt_clean

# The only latch allowed is the one inside hrx_clock_gate. read_slang flattens
# the design, so the gate latch is found by its output, the wrapper's
# enable_latched net, and every other latch fails the check.
yosys select -set latches t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u
yosys select -set gate_latches @latches %x:+\[Q\] w:*.enable_latched %i %x:+\[Q\] @latches %i
yosys select -assert-min 1 @gate_latches
yosys select -assert-none @latches @gate_latches %d
yosys check -assert
