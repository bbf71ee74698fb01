# One channel-clock unit synthesized on its own, in picoseconds

# Same channel period as the whole design
set channel_period 2046
create_clock -name clk_ch -period $channel_period [get_ports clk]

set_max_fanout 12 [current_design]

# A unit's inputs come from flops of its neighbours, sometimes through a little
# logic there, so they get a fifth of the cycle, and its outputs the same
set unit_share 0.2
set unit_inputs {}
foreach port [all_inputs] {
  if {[get_full_name $port] ni {clk rst_n}} {
    lappend unit_inputs $port
  }
}

set_input_delay -clock clk_ch -max [expr {$unit_share * $channel_period}] $unit_inputs
set_input_delay -clock clk_ch -min 20 $unit_inputs
set_output_delay -clock clk_ch -max [expr {$unit_share * $channel_period}] [all_outputs]
set_output_delay -clock clk_ch -min -20 [all_outputs]
