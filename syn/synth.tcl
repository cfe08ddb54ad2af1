# Synthesis of one unit for ASAP7 RVT at the slow corner
set top $::env(HRX_TOP)
set out $::env(HRX_OUT)
set libs $::env(HRX_LIBS)
set dff_lib $::env(HRX_DFF_LIB)

set macro_libs $::env(HRX_MACRO_LIBS)

# Cell views, so the checks see the library pins
foreach lib [concat $libs $dff_lib $macro_libs] {
  yosys read_liberty -lib -ignore_miss_dir -setattr blackbox $lib
}

# Other units stay black boxes, so every unit is mapped once
set blackbox_args {}
foreach module $::env(HRX_BLACKBOX) {
  lappend blackbox_args --blackboxed-module $module
}

# The 144-symbol decision prefix unrolls past the default loop limit.
# HRX_RAM_MACRO puts the RAM macros in place of the wrapper's arrays.
yosys read_slang --unroll-limit=100000 -DHRX_RAM_MACRO -I rtl/common {*}$::env(HRX_PARAMS) \
  {*}$blackbox_args --top $top {*}$::env(HRX_SOURCES)
yosys hierarchy -check -top $top
yosys synth -top $top -flatten -booth -noabc

# Cell mapping
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
# Every asynchronous reset goes onto the set-reset flop, the only one in the
# library. The clock-gate latch needs its own cell, because as a set-reset flop
# it would be timed as a setup between SETN and RESETN.
yosys dfflegalize -cell \$_DFF_P_ 01 -cell \$_DFFSR_PNN_ 01 -cell \$_DLATCH_N_ x
yosys rename -wire t:\$_DFF*
yosys dfflibmap -liberty $dff_lib {*}$dont_use
yosys opt -purge
# With a constraint file abc buffers and sizes its own high-fan-out nets.
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
yosys abc -D $::env(HRX_PERIOD) -constr $out/abc.constr {*}$lib_args {*}$dont_use
yosys setundef -zero
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys opt_clean -purge
yosys autoname
yosys check -assert

# Results
set macro_args {}
foreach lib $macro_libs {
  lappend macro_args -liberty $lib
}
yosys tee -q -o $out/stat.txt stat -liberty $dff_lib {*}$lib_args {*}$macro_args -top $top
yosys write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v

# Black boxes keep their parameter overrides, which the timing models do not
# take, so we drop them from the netlist.
set netlist [open $out/netlist.v]
set text [read $netlist]
close $netlist
regsub -all {#\(\s*(?:\.\w+\([^()]*\),?\s*)+\)\s*} $text {} text
set netlist [open $out/netlist.v w]
puts -nonewline $netlist $text
close $netlist
