# Setup timing at each corner, with the cell count, for the placement report
proc report_corner_timing {name} {
  set report [file join $::env(REPORTS_DIR) $name]
  close [open $report w]
  report_line $report "cells [sta::network_leaf_instance_count]"

  foreach corner $::env(CORNERS) {
    report_line $report "worst path at corner $corner"
    report_checks -path_delay max -corner $corner -digits 1 >> $report
    report_line $report "failing endpoints at corner $corner"
    report_checks -path_delay max -corner $corner -slack_max 0 -format end \
      -group_path_count 1000000 -endpoint_path_count 1 -digits 1 >> $report
  }
  report_line $report "end of report"
}

proc report_line {report text} {
  set channel [open $report a]
  puts $channel $text
  close $channel
}
