# Worst setup slack at the slow corner and worst hold slack at the fast corner

set filename $::env(REPORTS_DIR)/6_corner_slack.rpt
file delete -force $filename
foreach {check corner} {max WC min BC} {
  set channel [open $filename a]
  puts $channel "corner $corner"
  close $channel
  report_worst_slack -$check -corner $corner -digits 1 >> $filename
}
