# Time the reset pins again
# The reset tree stands by now, so recovery and removal count from clock tree synthesis on.
set async_pins [all_registers -async_pins]
unset_path_exceptions -to $async_pins

# Every asynchronous pin must now have a slack, unless it is tied off. The constraints leave the
# reset port untimed on purpose, so the synchronizer pins it reaches are not counted.
set reset_sync_pins {}
foreach pin [get_fanout -from [get_ports -quiet rst_n] -endpoints_only -flat] {
  dict set reset_sync_pins [get_full_name $pin] 1
}
set untimed_pins {}
foreach pin $async_pins {
  set slack [get_property $pin slack_max]
  if { $slack ne "INF" && $slack < 1e20 } {
    continue
  }
  if { [sta::pin_sim_logic_value $pin] in {0 1} } {
    continue
  }
  set name [get_full_name $pin]
  if { ![dict exists $reset_sync_pins $name] } {
    lappend untimed_pins $name
  }
}

# Stop here, because every later stage would leave these pins untimed.
if { [llength $untimed_pins] > 0 } {
  error "untimed asynchronous register pins after unset_path_exceptions:\
    [llength $untimed_pins] ([join [lrange $untimed_pins 0 4] {, }])"
}
puts "Asynchronous register pins: [llength $async_pins], every one timed or tied off"
unset -nocomplain async_pins reset_sync_pins untimed_pins pin slack name
