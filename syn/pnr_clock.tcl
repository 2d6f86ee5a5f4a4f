# Clock arrival at the flops at each corner

if {![info exists clock_report]} {
  set clock_report 4_clock_latency.rpt
}
set filename $::env(REPORTS_DIR)/$clock_report
file delete -force $filename
foreach corner {WC BC} {
  set channel [open $filename a]
  puts $channel "corner $corner"
  close $channel
  sta::redirect_file_append_begin $filename
  report_clock_latency -scenes $corner -include_internal_latency -digits 1
  sta::redirect_file_end
}
