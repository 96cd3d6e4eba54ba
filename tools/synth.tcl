# gatesyn script for one top at the slow corner

proc fail {message} {
  puts stderr "synth: $message"
  exit 1
}

# arguments
set options [dict create top "" out "" sdc "" rc "" reset "" stages "" threads 1 \
  filelist {} exclude {} source {} lib {} lef {} dont_use {}]
set repeated {filelist exclude source lib lef dont_use}
if {[llength $argv] % 2} {
  fail "arguments must come in pairs: $argv"
}
foreach {flag value} $argv {
  set key [string range $flag 1 end]
  if {[string index $flag 0] ne "-" || ![dict exists $options $key]} {
    fail "unknown argument $flag"
  }
  if {$key in $repeated} {
    dict lappend options $key $value
  } else {
    dict set options $key $value
  }
}
foreach key {top out sdc lib} {
  if {[dict get $options $key] eq ""} {
    fail "-$key is required"
  }
}
set top [dict get $options top]
set out [dict get $options out]

# sources
# A file list holds one path a line. Anything else (options, include folders, defines) is
# refused rather than skipped, because a silently dropped line would change the design.
set sources {}
foreach list_file [dict get $options filelist] {
  if {![file readable $list_file]} {
    fail "file list $list_file cannot be read"
  }
  set channel [open $list_file r]
  set lines [split [read $channel] "\n"]
  close $channel
  foreach line $lines {
    set line [string trim $line]
    if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[llength $line] != 1 || [string index $line 0] in {- +}} {
      fail "$list_file: cannot use the line '$line'"
    }
    set excluded 0
    foreach folder [dict get $options exclude] {
      if {[string match "[string trimright $folder /]/*" $line]} {
        set excluded 1
      }
    }
    if {!$excluded} {
      lappend sources $line
    }
  }
}
foreach extra [dict get $options source] {
  if {$extra ni $sources} {
    lappend sources $extra
  }
}
if {![llength $sources]} {
  fail "no sources for $top"
}
foreach path [concat $sources [dict get $options lib] [dict get $options lef] \
    [list [dict get $options sdc]]] {
  if {![file readable $path]} {
    fail "missing input $path"
  }
}
file mkdir $out

# libraries
# The standard cell Liberty must come first, because the first library sets the time and
# capacitance units (ps, fF) and the macro libraries are in ns and pF.
foreach liberty [dict get $options lib] {
  read_liberty $liberty
}
if {[llength [dict get $options dont_use]]} {
  set_dont_use [dict get $options dont_use]
}
read_lef [dict get $options lef]
if {[dict get $options rc] ne ""} {
  flow_source [dict get $options rc]
}

# design
set_thread_count [dict get $options threads]
set_design_rules -same_polarity
if {[dict get $options reset] ne ""} {
  set_reset_inputs [dict get $options reset]
}
read_rtl -top $top $sources
read_sdc [dict get $options sdc]

# The inner stages only guide the equivalence check and leave the netlist as it is.
if {[dict get $options stages] ne ""} {
  synthesize -stages [dict get $options stages]
} else {
  synthesize
}

# netlist and reports
write_netlist $out/$top.v
report_results > $out/results.rpt
report_checks -path_count 10 > $out/timing.rpt
report_checks -format end -path_count 200 > $out/endpoints.rpt
report_checks -format end -slack_max 0 -path_count 1000000 > $out/violations.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_cell_usage > $out/area.rpt
report_memories > $out/memories.rpt
report_check_types > $out/design_rules.rpt

# path groups
# Paths between registers and macros are the design's own. Paths from and to ports depend on the
# port delays, which at a unit's ports stand in for the neighbouring units.
set macros [get_cells -quiet -filter "is_macro==true" *]
set macro_pins [get_pins -quiet -of_objects $macros -filter "direction==input"]
set macro_clocks [get_pins -quiet -of_objects $macros -filter "is_register_clock==true"]
set internal_starts [concat [all_registers -clock_pins] $macro_clocks]
set internal_ends [concat [all_registers -data_pins] $macro_pins]
set groups [dict create]
if {[llength $internal_starts] && [llength $internal_ends]} {
  dict set groups internal [list -from $internal_starts -to $internal_ends]
}
if {[llength [all_inputs -no_clocks]]} {
  dict set groups input [list -from [all_inputs -no_clocks]]
}
if {[llength [all_outputs]]} {
  dict set groups output [list -to [all_outputs]]
}
dict for {group selection} $groups {
  report_checks {*}$selection -path_count 5 > $out/timing_$group.rpt
}

proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# The first path of a report is its worst, or none when the group has no timed path.
proc worst_path {path} {
  set text [read_text $path]
  if {[regexp {Endpoint (\S+), slack (-?[0-9.]+)\nStartpoint (\S+),} $text -> end slack start]} {
    return [list [format %.1f $slack] $start $end]
  }
  return {none none none}
}

# result file
set results [read_text $out/results.rpt]
foreach {key pattern} {
  cells {\ncells ([0-9]+)}
  registers {\nregisters ([0-9]+)}
  area {\narea ([0-9.]+)}
  tns {\ntotal negative slack (-?[0-9.]+)}
} {
  if {![regexp $pattern "\n$results" -> value]} {
    fail "results report has no $key"
  }
  set result($key) $value
}

set slack [worst_slack]
if {$slack >= 1e29} {
  fail "no timed path in $top, so there is no worst slack"
}
lassign [worst_path $out/timing.rpt] reported_slack start_point end_point
if {$reported_slack eq "none"} {
  fail "timing report has no worst path"
}

# The estimate adds the clock tree, port buffers and placed wires. It lists the latest path of
# each kind, and the least slack among them counts.
set estimate_slack none
set estimate_path none
set number {-?[0-9.]+}
set estimate_line "Path from (\\S+) to (\\S+): starts at $number, arrives at $number,"
append estimate_line " is needed at $number, slack ($number)"
foreach {match from to value} [regexp -all -inline $estimate_line [read_text $out/estimate.rpt]] {
  if {$estimate_slack eq "none" || $value < $estimate_slack} {
    set estimate_slack $value
    set estimate_path "$from -> $to"
  }
}
if {$estimate_slack ne "none"} {
  set estimate_slack [format %.1f $estimate_slack]
}

set period none
foreach clock [all_clocks] {
  set period [get_property $clock period]
}

set channel [open $out/result.txt w]
puts $channel "top $top"
puts $channel "period_ps $period"
puts $channel "cells $result(cells)"
puts $channel "registers $result(registers)"
puts $channel "area_um2 $result(area)"
puts $channel [format "worst_slack_ps %.1f" $slack]
puts $channel [format "total_negative_slack_ps %.1f" $result(tns)]
puts $channel "worst_path $start_point -> $end_point"
foreach group {internal input output} {
  set worst {none none none}
  if {[dict exists $groups $group]} {
    set worst [worst_path $out/timing_$group.rpt]
  }
  lassign $worst group_slack group_start group_end
  puts $channel "${group}_slack_ps $group_slack"
  puts $channel "${group}_path $group_start -> $group_end"
}
puts $channel "estimate_slack_ps $estimate_slack"
puts $channel "estimate_path $estimate_path"
close $channel

# failing endpoints by instance
set outputs {}
foreach port [all_outputs] {
  lappend outputs [get_full_name $port]
}
set counts [dict create]
foreach {match end value start} [regexp -all -inline -line \
    {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$} [read_text $out/violations.rpt]] {
  if {$end in $outputs} {
    set owner "(outputs)"
  } elseif {[string first . $end] > 0} {
    set owner [lindex [split $end .] 0]
  } else {
    set owner "($top)"
  }
  dict incr counts $owner
  if {![info exists owner_slack($owner)] || $value < $owner_slack($owner)} {
    set owner_slack($owner) $value
    set owner_path($owner) "$start -> $end"
  }
}
set channel [open $out/violations_by_instance.txt w]
foreach owner [lsort [dict keys $counts]] {
  puts $channel [format "%-20s %6d %9.1f  %s" $owner [dict get $counts $owner] \
    $owner_slack($owner) $owner_path($owner)]
}
close $channel

# worst path into each instance with failing endpoints
set channel [open $out/paths_by_instance.rpt w]
close $channel
foreach owner [lsort [dict keys $counts]] {
  set end [lindex [split $owner_path($owner) " "] end]
  set target [expr {$owner eq "(outputs)" ? [get_ports $end] : [get_pins $end]}]
  report_checks -to $target -path_count 1 >> $out/paths_by_instance.rpt
}
