# Global routing layers and capacity

set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.05

# Hold back half of Metal2 for pin access
# Every cell pin is on Metal1 and is reached by a Via1 landing on Metal2, which global routing
# does not count. With the platform's 5 % it filled Metal2 and left Metal4 and Metal5 almost
# empty, and detailed routing could not clear the Metal2 spacing and short violations.
set_global_routing_layer_adjustment Metal2 0.5

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
