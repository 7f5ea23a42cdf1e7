# worst slack per path group, corner and check, on the extracted parasitics
set slack_report $::env(REPORTS_DIR)/6_corner_slack.rpt
close [open $slack_report w]
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set channel [open $slack_report a]
    puts $channel "corner $corner $delay"
    close $channel
    report_checks -path_delay $delay -corner $corner -format slack_only -digits 1 >> $slack_report
  }
}
set channel [open $slack_report a]
puts $channel "routed [design_is_routed]"
close $channel
