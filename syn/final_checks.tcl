# Slack per corner and unrouted nets, after the flow's final report

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack -scene $corner -$min_max]
    set total [sta::total_negative_slack -scene $corner -$min_max]
    puts $report [format "%s %s worst_slack %.2f tns %.2f" $check $corner $worst $total]
  }
}

# Signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"

close $report
