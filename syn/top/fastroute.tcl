# Global routing layers of the top. The grid stops at M6, so M8 and M9 carry
# nothing but the nets between the blocks, and global routing keeps all their
# tracks rather than the platform's quarter in hand.
set_global_routing_layer_adjustment $::env(MIN_ROUTING_LAYER)-M7 0.25
set_global_routing_layer_adjustment M8-$::env(MAX_ROUTING_LAYER) 0
set_routing_layers -clock $::env(MIN_CLK_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
set_routing_layers -signal $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER)
