# Figures of one timing state by corner, one "key value" per line

proc layout_slacks { corner delay } {
  set slacks {}
  foreach path_end [find_timing_paths -path_delay $delay -corner $corner \
                      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0] {
    set slack [get_property $path_end slack]
    if { $slack < 0 } {
      lappend slacks [list $slack [get_full_name [get_property $path_end endpoint]]]
    }
  }
  return $slacks
}

proc layout_worst_slack { corner delay } {
  set path_ends [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack]
  if { [llength $path_ends] == 0 } {
    error "no $delay path at corner $corner"
  }
  return [get_property [lindex $path_ends 0] slack]
}

proc layout_corner_report { file_name failing_name } {
  set out [open $file_name w]
  set failing [open $failing_name w]

  foreach {corner delay kind} {WC max setup BC max setup WC min hold BC min hold} {
    set slacks [layout_slacks $corner $delay]
    set total 0.0
    foreach item $slacks {
      set total [expr { $total + [lindex $item 0] }]
      puts $failing "$corner $kind [format %.1f [lindex $item 0]] [lindex $item 1]"
    }
    puts $out "${kind}_wns_${corner} [format %.1f [layout_worst_slack $corner $delay]]"
    puts $out "${kind}_tns_${corner} [format %.1f $total]"
    puts $out "${kind}_failing_${corner} [llength $slacks]"
  }

  # clock skew at the setup checks
  foreach corner {WC BC} {
    with_output_to_variable skew_text { report_clock_skew -setup -corner $corner }
    set skew ""
    foreach line [split $skew_text "\n"] {
      if { [regexp {^\s*(-?[0-9.]+)\s+setup skew\s*$} $line -> value] } {
        set skew $value
      }
    }
    if { $skew == "" } {
      error "no setup skew in report_clock_skew at corner $corner"
    }
    puts $out "clock_skew_${corner} $skew"
  }

  close $failing
  close $out
}
