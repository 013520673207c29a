source $::env(PLATFORM_DIR)/fastroute.tcl

# M8 HEADROOM
# Global routing leaves half of M8 to detailed routing instead of a quarter, because detailed routing
# bent M8 wires around the via stacks where it found more nets than tracks, and left Min Step violations.
set_global_routing_layer_adjustment M8 0.5
