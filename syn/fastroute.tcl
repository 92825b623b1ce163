# Global routing of the large units. Metal2 carries the escape of nearly
# every cell pin, so the global router keeps half of its tracks back, and a
# third of Metal3. Long wires then go up to Metal4 and Metal5, which the
# platform's setting left almost empty.
set_global_routing_layer_adjustment Metal2 0.50
set_global_routing_layer_adjustment Metal3 0.30
set_global_routing_layer_adjustment Metal4 0.10
set_global_routing_layer_adjustment Metal5 0.10

set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
