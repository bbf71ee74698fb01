# Decoder synthesized alone, in picoseconds

# Channel clock, with the frequency offset and the phase-interpolator step
# taken off as in the block's constraints
set channel_period 2046
create_clock -name clk_ch -period $channel_period [get_ports clk]
set_max_fanout 12 [current_design]

# Ports: the neighbour uses 40% of the cycle
set clock_reset [get_ports {clk rst_n}]
set inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact $clock_reset $port] < 0} {
    lappend inputs $port
  }
}
set_input_delay -clock clk_ch -max [expr {0.4 * $channel_period}] $inputs
set_input_delay -clock clk_ch -min 20 $inputs
set_output_delay -clock clk_ch -max [expr {0.4 * $channel_period}] [all_outputs]
set_output_delay -clock clk_ch -min -20 [all_outputs]
