# timing repair on the extracted wires of the detailed route
# The repairs before routing work on estimated wires, and the routed clock and data wires at the LLR
# banks' write data pins took more hold slack at the fast corner than their margin. The routed design
# is therefore extracted, repaired where it falls short and routed again, with the stock router
# options.
define_process_corner -ext_model_index 0 X
repair_routed_timing -hold_margin $::env(ROUTED_HOLD_MARGIN) \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -route_args $::all_args

# a repair round that is undone leaves the wires of the round before it, so the violations and
# the opens are counted again on the wires that stay
detailed_route -check_only -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt
set wiring [open $::env(REPORTS_DIR)/wiring.txt w]
puts $wiring "wiring_faults [check_wiring]"
close $wiring
