# Early DFE repair with a slew limit on the group pins

source [file join [file dirname [info script]] repair.tcl]

# The group abstract gives its pins no slew limit, and the resizer left the
# nets between the earlier DFE macros unbuffered (2.8 ns of slew on one
# prefix net). The library's own limit of 320 ps is applied to every pin.
set_max_transition 320 [current_design]
