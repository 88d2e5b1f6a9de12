# the flow's timing metrics take the worst of all corners, and its route check gives no count
set checks [open $::env(REPORTS_DIR)/6_pnr_checks.rpt w]
foreach corner $::env(CORNERS) {
  set setup [format %.1f [worst_slack -corner $corner -max]]
  set hold [format %.1f [worst_slack -corner $corner -min]]
  puts $checks "corner $corner setup $setup hold $hold"
}

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $checks "unrouted nets $unrouted"
close $checks
