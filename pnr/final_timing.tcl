set results $::env(RESULTS_DIR)
set report [file join $::env(REPORTS_DIR) 6_final_check.rpt]
close [open $report w]

proc report_line {report text} {
  set channel [open $report a]
  puts $channel $text
  close $channel
}

# LIBRARIES AND DESIGN
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env([string toupper $corner]_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db [file join $results 6_final.odb]
read_sdc [file join $results 6_final.sdc]
set_propagated_clock [all_clocks]

# One extraction serves both corners, as in the flow's final stage
foreach corner $::env(CORNERS) {
  read_spef -corner $corner [file join $results 6_final.spef]
}

# CELLS AND AREA
# Fill and tap cells are left out of the count and the area.
set block [ord::get_db_block]
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST}} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
report_line $report "cells $cells"
report_line $report "macros $macros"
report_line $report [format "area %.1f" $area]

# ROUTING
# A signal net that joins two or more pins and has no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    report_line $report "unrouted net [$net getName]"
  }
}
report_line $report "unrouted nets $unrouted"
report_line $report "design routed [design_is_routed]"

# TIMING
# At each corner on the extracted wires, the worst path of each path group,
# then every endpoint that fails
foreach corner $::env(CORNERS) {
  foreach {side delay} {setup max hold min} {
    report_line $report "worst $side path at corner $corner"
    report_checks -path_delay $delay -corner $corner -digits 3 >> $report
    report_line $report "failing $side endpoints at corner $corner"
    report_checks -path_delay $delay -corner $corner -slack_max 0 -format end \
      -group_path_count 1000000 -endpoint_path_count 1 -digits 3 >> $report
  }
}

# Worst slacks over both corners, to check the sections against
report_line $report "worst setup slack [sta::worst_slack -max]"
report_line $report "worst hold slack [sta::worst_slack -min]"
report_line $report "end of report"
