# Sign-off figures on the extracted layout
source [file join [file dirname [info script]] corner_report.tcl]
layout_corner_report $::env(REPORTS_DIR)/6_final_corners.rpt $::env(REPORTS_DIR)/6_final_failing.rpt

# cells, registers, macros and area
set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / $microns / $microns }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
  } elseif { [lsearch -exact $physical_only [$master getName]] < 0 } {
    incr cells
    set cell_area [expr { $cell_area + $area }]
  }
}

set registers 0
foreach register [all_registers -cells] {
  if { ![[[$block findInst [get_full_name $register]] getMaster] isBlock] } {
    incr registers
  }
}

set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / $microns / $microns }]

# design rules, antennas and open wires
set drc_file $::env(REPORTS_DIR)/6_final_drc.rpt
drt::check_drc -output_file $drc_file
set drc_count 0
set drc_report [open $drc_file r]
foreach line [split [read $drc_report] "\n"] {
  set line [string trim $line]
  if { [string match "violation type:*" $line] } {
    incr drc_count
  } elseif { $line != "" && ![string match "srcs:*" $line] && ![string match "bbox = *" $line] } {
    error "cannot parse the DRC report line: $line"
  }
}
close $drc_report
set antenna_count [check_antennas -report_file $::env(REPORTS_DIR)/6_final_antenna.rpt]

# signal nets of two or more pins without a wire
set unrouted_nets {}
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [$net getBTermCount] + [llength [$net getITerms]] > 1 && [$net getWire] eq "NULL" } {
    lappend unrouted_nets [$net getName]
  }
}
set unrouted_report [open $::env(REPORTS_DIR)/6_final_unrouted.rpt w]
foreach name $unrouted_nets {
  puts $unrouted_report $name
}
close $unrouted_report
if { [llength $unrouted_nets] == 0 && ![design_is_routed] } {
  error "design_is_routed finds an unrouted net that the net count missed"
}

# The wiring check for opens and dead ends is the router's own command, so it is sourced from the
# file that the tool include names.
source $::env(LAYOUT_WIRING_CHECK_TCL)
set open_count [layout_wiring_faults]

set out [open $::env(REPORTS_DIR)/6_final_design.rpt w]
puts $out "cells $cells"
puts $out "registers $registers"
puts $out "macros $macros"
puts $out "cell_area_um2 [format %.1f $cell_area]"
puts $out "macro_area_um2 [format %.1f $macro_area]"
puts $out "core_area_um2 [format %.1f $core_area]"
puts $out "utilization_percent [format %.1f [expr { 100.0 * ($cell_area + $macro_area) / $core_area }]]"
puts $out "drc_violations $drc_count"
puts $out "antenna_violations $antenna_count"
puts $out "unrouted_nets [llength $unrouted_nets]"
puts $out "wiring_faults $open_count"
close $out
