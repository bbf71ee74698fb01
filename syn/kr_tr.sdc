# Timing recovery synthesized on its own, in picoseconds

set channel_period 2046
create_clock -name clk_ch -period $channel_period [get_ports clk]
set_max_fanout 12 [current_design]

# The ADC word and the read gate come from the block's ports, which give the
# neighbour 40% of the cycle as in the whole design. The other inputs come
# from flops of the sequencer and the front end.
set port_inputs [get_ports {adc_sample* read_gate}]
set unit_inputs [get_ports {seq_rx_start fe_eq_first seq_rx_cmd* seq_rx_profile* seq_rx_freq* seq_rx_freq_known
  fe_eq_valid fe_eq_sample* fe_ta_flag}]
set_input_delay -clock clk_ch -max [expr {0.4 * $channel_period}] $port_inputs
set_input_delay -clock clk_ch -min 20 $port_inputs
set_input_delay -clock clk_ch -max [expr {0.2 * $channel_period}] $unit_inputs
set_input_delay -clock clk_ch -min 20 $unit_inputs

# The PI code leaves the block, the rest goes to flops of its neighbours
set_output_delay -clock clk_ch -max [expr {0.4 * $channel_period}] [get_ports {pi_code*}]
set_output_delay -clock clk_ch -max [expr {0.2 * $channel_period}] [get_ports {tr_seq_freq* tr_adapt*}]
set_output_delay -clock clk_ch -min -20 [get_ports {pi_code* tr_seq_freq* tr_adapt*}]
