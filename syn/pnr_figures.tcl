set figures [open $::env(REPORTS_DIR)/figures.txt w]

puts $figures "period [get_property [get_clocks clk] period]"

foreach corner $::env(CORNERS) {
  puts $figures [format "corner %s setup_ws %.1f setup_tns %.1f hold_ws %.1f hold_tns %.1f" $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

# signal nets with two or more pins and no wire
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $figures "signal_nets $signal_nets"
puts $figures "unrouted_nets $unrouted_nets"

close $figures
