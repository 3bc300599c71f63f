source [file join [file dirname [info script]] corner_timing.tcl]
report_corner_timing 3_6_place_repair_timing_corners.rpt
