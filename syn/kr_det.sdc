# Detector bank on its own, in picoseconds, at the channel clock of the full design

set channel_period 2046

create_clock -name clk_ch -period $channel_period [get_ports clk]

set_max_fanout 12 [current_design]

# Its stream partners are the interleave buffer and the scheduler, which get
# 40% of the cycle on either side, as the ports of the full design do
set port_share 0.4
set inputs [get_ports {rst_n start target* llr_scale* in_valid in_sample* in_erasure* in_apriori*
  out_ready}]
set outputs [get_ports {in_ready out_valid out_llr* out_hard*}]

set_input_delay -clock clk_ch -max [expr {$port_share * $channel_period}] $inputs
set_input_delay -clock clk_ch -min 20 $inputs
set_output_delay -clock clk_ch -max [expr {$port_share * $channel_period}] $outputs
set_output_delay -clock clk_ch -min -20 $outputs
