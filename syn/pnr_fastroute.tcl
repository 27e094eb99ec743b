# Global routing layers

# Set the platform's routing layers with the layer adjustment of the unit's
# ROUTING_LAYER_ADJUSTMENT, where the platform script fixes it at 25 %
set layers $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set_global_routing_layer_adjustment $layers $::env(ROUTING_LAYER_ADJUSTMENT)
set_routing_layers -clock $::env(MIN_CLK_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set_routing_layers -signal $layers
