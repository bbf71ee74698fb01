# Front end synthesized on its own, in picoseconds

set channel_period 2046
create_clock -name clk_ch -period $channel_period [get_ports clk]
set_max_fanout 12 [current_design]

# The ADC word and the read gate come from the block's ports, which give the
# neighbour 40% of the cycle as in the whole design. The other inputs come
# from flops of the sequencer and the adaptation unit.
set port_inputs [get_ports {adc_sample* read_gate}]
set unit_inputs [get_ports {seq_rx_start seq_rx_replay seq_rx_profile* adapt_fe_replay_valid adapt_fe_replay_sample*
  adapt_fe_tap_valid adapt_fe_tap*}]
set_input_delay -clock clk_ch -max [expr {0.4 * $channel_period}] $port_inputs
set_input_delay -clock clk_ch -min 20 $port_inputs
set_input_delay -clock clk_ch -max [expr {0.2 * $channel_period}] $unit_inputs
set_input_delay -clock clk_ch -min 20 $unit_inputs

# Every output goes to flops of the timing, slot and adaptation units
set_output_delay -clock clk_ch -max [expr {0.2 * $channel_period}] [all_outputs]
set_output_delay -clock clk_ch -min -20 [all_outputs]
