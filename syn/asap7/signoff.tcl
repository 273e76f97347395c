# Figures for the layout report, after extraction of the routed design

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Slack of each corner
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    puts $report [format "slack %s %s worst %.2f total %.2f" $corner $check \
      [worst_slack $side -corner $corner] [total_negative_slack $side -corner $corner]]
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts $report "unrouted $unrouted"
puts $report "routed [design_is_routed]"

close $report
