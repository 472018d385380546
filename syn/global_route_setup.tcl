# =============================================================================
# global_route_setup.tcl : lower-layer capacity and SRAM hold target
# =============================================================================

# The platform takes 5 % off every routing layer. Where the cell pins crowd
# Metal2 and Metal3, global routing then keeps nearly every wire there, and
# detailed routing is left with tens of thousands of Metal2 shorts and
# spacing faults to mend. A unit that sets MNM_LOWER_LAYER_ADJUSTMENT takes
# that share off Metal2 and Metal3 instead, which moves wires to Metal4 and
# Metal5.
if {[info exists ::env(MNM_LOWER_LAYER_ADJUSTMENT)] && $::env(MNM_LOWER_LAYER_ADJUSTMENT) ne ""} {
  set_global_routing_layer_adjustment Metal2-Metal3 $::env(MNM_LOWER_LAYER_ADJUSTMENT)
  puts "global_route_setup: Metal2 and Metal3 at $::env(MNM_LOWER_LAYER_ADJUSTMENT)"
}

source [file join [file dirname [info script]] sram_hold_add.tcl]
