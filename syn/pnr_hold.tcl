# hold repair after the clock tree, past the stock cap on hold buffers
# The list slices and the SC-flip stage memory load their registers straight from the elements, so
# each of those registers wants a hold buffer at the fast corner, more than the stock cap allows.
if {[worst_slack -min] < $::env(HOLD_SLACK_MARGIN)} {
  repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 50 -verbose
  detailed_placement
  check_placement -verbose
}
