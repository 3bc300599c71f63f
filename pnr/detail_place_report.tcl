source [file join [file dirname [info script]] corner_timing.tcl]
report_corner_timing 3_5_place_dp_corners.rpt
