# Worst slack of each check at each corner, and the clock arrival at the flops

set filename $::env(REPORTS_DIR)/6_corner_slack.rpt
set channel [open $filename w]
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $channel "corner $corner $check none"
      continue
    }
    set slack [get_property [lindex $paths 0] slack]
    puts $channel [format "corner %s %s %.2f" $corner $check $slack]
  }
}
close $channel

# Record the worst paths in full
foreach corner {WC BC} {
  report_checks -path_delay max -scenes $corner -format full_clock -digits 1 >> $filename
  report_checks -path_delay min -scenes $corner -format full_clock -digits 1 >> $filename
}
set clock_report 6_clock_latency.rpt
source [file join [file dirname [info script]] pnr_clock.tcl]
