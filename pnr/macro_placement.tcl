# Fixed macro placement

# Every pin edge (the left edge in R0, the right edge in MY) faces a channel at least 25 um wide.
# Y values are multiples of the 48 nm M4 pitch, so that every pin lies on an M4 track.

# The register files' pin edge must sit 20 nm right of an M5 track (x = 0.032 um modulo 0.048),
# so that the via beside each pin lands on it. At 346.5 um the router left about 1,500 spacing
# faults and shorts along that edge. Both side edges also keep 1 um or more from the grid's M5
# straps, which come in pairs every 5.4 um, because the supply vias onto a macro's own M4 straps
# are left out where a strap crosses its end.

# trigger table, four columns of two, pins east
set trigger_x {14.95 79.75 144.55 209.35}
set trigger_y {12.0 100.8}
for {set row 0} {$row < 4} {incr row} {
  for {set col 0} {$col < 2} {incr col} {
    place_macro -macro_name "u_trigger_table.u_ram.g_macros.g_row_tile\[$row\].g_col_tile\[$col\].g_wide.u_macro" \
      -location [list [lindex $trigger_x $row] [lindex $trigger_y $col]] -orientation MY
  }
}

# template RAM, above the first trigger column with its pin edge in line
place_macro -macro_name "u_tx_framer.u_line_read.u_template_ram.g_macros.g_row_tile\[0\].g_col_tile\[0\].g_narrow.u_macro" \
  -location {31.48 196.8} -orientation MY

# register files, one column on the east side, pins west
set regfile_y {12.0 55.2 98.4 141.6 184.8 228.0 271.2 314.4}
set slot 0
foreach unit {u_rx_copy.u_buffer u_tx_framer.u_host_tx.u_buffer} {
  for {set row 0} {$row < 2} {incr row} {
    for {set col 0} {$col < 2} {incr col} {
      place_macro -macro_name "$unit.g_macros.g_row_tile\[$row\].g_col_tile\[$col\].u_macro" \
        -location [list 346.496 [lindex $regfile_y $slot]] -orientation R0
      incr slot
    }
  }
}
