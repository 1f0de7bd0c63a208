# Global routing layers and capacity for usher_demod: the platform's file with a larger
# capacity reduction. The platform reserves 5 % of each layer's tracks; at that figure the
# global router fills Metal2 and Metal3 near the cells' pins and leaves Metal4 and Metal5
# almost empty, and the detailed router then meets many Metal2 spacing faults and shorts.
# Reserving 30 % spreads the global routes over the upper layers.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.3

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
