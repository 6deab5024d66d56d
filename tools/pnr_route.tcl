# =============================================================================
# pnr_route.tcl : laypnr hook after detailed routing
# =============================================================================

# The flow repairs nothing after detailed routing, and hold fixed on global
# routes came back there by up to 160 ps on port paths of the larger units.
repair_routed_timing -hold_margin 10 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)]
