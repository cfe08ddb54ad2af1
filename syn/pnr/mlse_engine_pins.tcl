# Engine clock at the middle of the bottom edge

source [file join [file dirname [info script]] macro_util.tcl]

# The clock tree's root sits at the middle of the steps, and the other ports
# are left to the pin placer, which puts them beside the steps they serve.
hrx_clock_pin_bottom_middle
