# Global routing capacity

# Give the repair unit's routes over its record RAMs more room
# Its 5,751 pins fill the whole core edge, so the inputs beside the two
# fakeram_256x128 macros at the edge cross them on M5 to M7. At the
# platform's 25 % reserve the global router ended with 169 overflows
# (GRT-0116), all over or beside the macros.
if {$::env(DESIGN_NAME) == "aq_repair"} {
  set_global_routing_layer_adjustment \
    $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.10
}
