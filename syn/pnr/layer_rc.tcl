# Layer RC for a parent that routes up to M9
# M1 to M7 must stay as the platform has them, because the flow's detailed
# placement sources the platform's file again on its own.
source $::env(PLATFORM_DIR)/setRC.tcl

# The tech LEF gives no thickness, so we take M8 and M9 as M7 scaled by their
# width (0.040 against 0.032 um) in every dimension: R by 1/1.25^2, C unchanged.
set_layer_rc -layer M8 -resistance 8.01990E-03 -capacitance 1.47030E-01
set_layer_rc -layer M9 -resistance 8.01990E-03 -capacitance 1.47030E-01
