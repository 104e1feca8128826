# =============================================================================
# rw_pe_grt.tcl
# Global routing layer adjustment for the engine
# =============================================================================

# At the default 25 %, and at 12 % with 30 rip-up iterations, the engine's
# crowded die edge keeps a few hundred overflows
set_global_routing_layer_adjustment \
  $::env(MIN_ROUTING_LAYER)-$::env(MAX_ROUTING_LAYER) 0.05
