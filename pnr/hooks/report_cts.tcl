# Timing by corner after the clock tree
source [file join [file dirname [info script]] corner_report.tcl]
layout_corner_report $::env(REPORTS_DIR)/4_cts_corners.rpt $::env(REPORTS_DIR)/4_cts_failing.rpt
