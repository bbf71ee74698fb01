# Iteration scheduler synthesized on its own, in picoseconds

# Channel clock as at the top level (nominal 2083 ps less the frequency offset
# and the phase-interpolator step)
set channel_period 2046

create_clock -name clk_ch -period $channel_period [get_ports clk]

set_max_fanout 12 [current_design]

# Every port faces another unit of the channel domain. We give the neighbour
# 40% of the cycle on each side, as the top level does for its channel ports.
set port_share 0.4
set clock_reset [get_ports {clk rst_n}]
set unit_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact $clock_reset $port] < 0} {
    lappend unit_inputs $port
  }
}

set_input_delay -clock clk_ch -max [expr {$port_share * $channel_period}] $unit_inputs
set_input_delay -clock clk_ch -min 20 $unit_inputs
set_output_delay -clock clk_ch -max [expr {$port_share * $channel_period}] [all_outputs]
set_output_delay -clock clk_ch -min -20 [all_outputs]
