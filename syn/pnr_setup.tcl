# setup repair after global route, with room for the routed wires
# The stock step repairs setup to its margin on estimated wires and then hold. Detailed routing then
# took up to 78 ps more on the APB input paths into ff_csr, which carry the hold buffers of the fast
# corner, so paths under a wider margin are repaired again, keeping every buffer. Hold is checked
# once more, and the guides are written anew.
set route_margin 120
if {[worst_slack -max] < $route_margin} {
  global_route -start_incremental
  repair_timing -setup -setup_margin $route_margin -repair_tns 100 -skip_buffer_removal -verbose
  if {[worst_slack -min] < 0} {
    repair_timing -hold -verbose
  }
  detailed_placement
  global_route -end_incremental
  check_placement -verbose
  estimate_parasitics -global_routing
  write_guides $::env(RESULTS_DIR)/route.guide
}
