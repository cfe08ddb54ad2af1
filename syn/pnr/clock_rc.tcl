# Layer RC with the engine's clock wires estimated on M6 and M7
# Signal wires keep the platform's estimate. The global router takes the
# clock on M6 and M7 only (MIN_CLK_ROUTING_LAYER), so its estimate before
# routing is theirs as well.
source $::env(PLATFORM_DIR)/setRC.tcl
set_wire_rc -clock -layers {M6 M7}
