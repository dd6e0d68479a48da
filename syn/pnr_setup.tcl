# setup and hold repair after global route, with room for the routed wires
# The stock step repairs setup to its margin on estimated wires and then hold. Detailed routing then
# took up to 78 ps more on the APB input paths into ff_csr, which carry the hold buffers of the fast
# corner, so paths under a wider margin are repaired again, keeping every buffer. Hold is repaired
# to its own margin whenever it is short of it, since the routed wires move hold slack too, and the
# guides are written anew after either repair.
set route_margin 120
set hold_margin $::env(HOLD_SLACK_MARGIN)
set setup_short [expr {[worst_slack -max] < $route_margin}]
set hold_short [expr {[worst_slack -min] < $hold_margin}]
if {$setup_short || $hold_short} {
  global_route -start_incremental
  if {$setup_short} {
    repair_timing -setup -setup_margin $route_margin -repair_tns 100 -skip_buffer_removal -verbose
  }
  if {[worst_slack -min] < $hold_margin} {
    repair_timing -hold -hold_margin $hold_margin -verbose
  }
  detailed_placement
  global_route -end_incremental
  check_placement -verbose
  estimate_parasitics -global_routing
  write_guides $::env(RESULTS_DIR)/route.guide
}
