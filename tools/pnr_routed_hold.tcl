# ============================================================================
# pnr_routed_hold.tcl : hold repair on extracted wires after routing
# ============================================================================

# Estimates before routing give long nets to the RAM macros up to twice their
# extracted delay, so the earlier hold repairs pass macro data pins that miss
# hold once routed. Hold is repaired again on the extracted wires of the
# routed block. Each reroute takes the flow's own router options, so the DRC
# report that sign-off reads is that of the final wiring.
define_process_corner -ext_model_index 0 X
repair_routed_timing -hold_margin 5 \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -route_args $::all_args
