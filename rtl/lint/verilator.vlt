`verilator_config
// Waivers, each with its reason

// The package file is named after the package plus its prefix convention, not the first module
lint_off -rule DECLFILENAME -file "*/af_pkg.sv"

// Resets also feed the disable clauses of the concurrent assertions, which lint takes for a synchronous use
lint_off -rule SYNCASYNCNET

// The queue reads only its own fields of the configuration, fire and parser event structs
lint_off -rule UNUSEDSIGNAL -file "*/af_order_queue.sv" -match "Bits of signal are not used: 'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/af_order_queue.sv" -match "Bits of signal are not used: 'fire'*"
lint_off -rule UNUSEDSIGNAL -file "*/af_order_queue.sv" -match "Bits of signal are not used: 'parse_evt'*"

// The trigger table reads only the margin and the template descriptors' enable and length
lint_off -rule UNUSEDSIGNAL -file "*/af_trigger_table.sv" -match "Bits of signal are not used: 'cfg'*"

// The RX copy reads only the maximum frame length of the configuration
lint_off -rule UNUSEDSIGNAL -file "*/af_rx_copy.sv" -match "Bits of signal are not used: 'cfg'*"

// The output stage reads only the mode and marker settings of the configuration and the stamp of
// the fire register
lint_off -rule UNUSEDSIGNAL -file "*/af_tx_lanes.sv" -match "Bits of signal are not used: 'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/af_tx_lanes.sv" -match "Bits of signal are not used: 'fire'*"

// The host buffer reads only the enable and the cap of the configuration
lint_off -rule UNUSEDSIGNAL -file "*/af_host_tx.sv" -match "Bits of signal are not used: 'cfg'*"

// The parser's UDP stage and the feed framer read only their own fields of the configuration
lint_off -rule UNUSEDSIGNAL -file "*/af_udp_walk.sv" -match "Bits of signal are not used: 'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/af_feed_framer.sv" -match "Bits of signal are not used: 'cfg'*"
