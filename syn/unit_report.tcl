# figures that the unit table reads, one line each
set report [open $::env(REPORTS_DIR)/6_unit.rpt w]

foreach corner $::env(CORNERS) {
  puts $report [format "setup_slack %s %.3f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold_slack %s %.3f" $corner [worst_slack -min -corner $corner]]
}

# A net with two or more pins and no wire was left by the router.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"

close $report
