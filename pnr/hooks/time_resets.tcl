# Time the reset pins again
# The reset tree stands by now, so recovery and removal count from clock tree synthesis on.
set async_pins [all_registers -async_pins]
unset_path_exceptions -to $async_pins

# Stop if the exception stayed, because every later stage would then leave the resets untimed.
set timed_pins [find_timing_paths -path_delay max -to $async_pins -group_path_count 1]
if { [llength $timed_pins] == 0 } {
  error "the asynchronous pins are still not timed after unset_path_exceptions"
}
unset async_pins timed_pins
