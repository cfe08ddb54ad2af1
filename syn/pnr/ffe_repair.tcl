# FFE repair with a slew limit on the slice pins

source [file join [file dirname [info script]] repair.tcl]

# The slice abstract gives its input pins no slew limit, so the resizer left
# nets of several nanoseconds to them (a sample reaches 24 slices). The
# library's own limit of 320 ps is applied to every pin.
set_max_transition 320 [current_design]
