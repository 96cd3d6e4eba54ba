# Alford-T2T timing constraints (times in ps, loads in fF)

# core clock, 400 MHz
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# port delays
# Every port is in clk. Until the gearbox and host sides give their own budgets, the far side
# takes 30% of the period at most (750 ps) and nothing at least.
set port_delay_max [expr {0.30 * $clock_period}]
set port_delay_min 0
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $port_delay_max $data_inputs
set_input_delay -clock clk -min $port_delay_min $data_inputs
set_output_delay -clock clk -max $port_delay_max [all_outputs]
set_output_delay -clock clk -min $port_delay_min [all_outputs]

# drive, load and fan-out
# The fan-out limit makes synthesis buffer wide enables (tx_ready, for one) itself, so that its
# timing shows their real delay instead of one cell driving 80 pins. Layout repairs to the same
# limit.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
set_max_fanout 24 [current_design]

# asynchronous reset
# rst_n reaches only the asynchronous pins of the reset synchronizer, whose two stages retime its
# release to clk, so no path from the port is timed. The synchronized reset is still timed from
# its register by the recovery and removal checks.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port]} {
  set_false_path -from $reset_port
}
