# setup repair after global route, past the hold repair there
# The stock step repairs setup and then hold, and the hold buffers it places move cells off the
# paths it has just repaired, mostly the APB input paths into ff_csr. Setup is repaired again with the
# same margin, keeping every buffer, hold is checked once more, and the guides are written anew.
if {[worst_slack -max] < $::env(SETUP_SLACK_MARGIN)} {
  global_route -start_incremental
  repair_timing -setup -setup_margin $::env(SETUP_SLACK_MARGIN) -repair_tns 100 -skip_buffer_removal -verbose
  if {[worst_slack -min] < 0} {
    repair_timing -hold -verbose
  }
  detailed_placement
  global_route -end_incremental
  check_placement -verbose
  estimate_parasitics -global_routing
  write_guides $::env(RESULTS_DIR)/route.guide
}
