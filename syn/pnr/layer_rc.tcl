# Layer RC for a parent that routes up to M9
# M1 to M7 must stay as the platform has them, because the flow's detailed
# placement sources the platform's file again on its own.
source $::env(PLATFORM_DIR)/setRC.tcl

# Resistance at minimum width from the platform's extraction rules, which
# agree with setRC.tcl within 0.2 % on M6 and M7. The tech LEF gives no
# thickness, so the capacitance is taken as M7's.
set_layer_rc -layer M8 -resistance 8.45E-03 -capacitance 1.47030E-01
set_layer_rc -layer M9 -resistance 8.89E-03 -capacitance 1.47030E-01
