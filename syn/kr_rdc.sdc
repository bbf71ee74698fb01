# Krafla-RDC timing constraints, in picoseconds

# Channel clock. The nominal word period is 2083 ps. We take 0.2% off for the
# frequency offset and another 33 ps because a phase-interpolator step of up
# to 16 codes shortens one cycle by that much: 2083 x 0.998 - 33 = 2046.
set channel_period 2046
set host_period 4167

create_clock -name clk_ch -period $channel_period [get_ports clk_ch]
create_clock -name clk_host -period $host_period [get_ports clk_host]

# Fan-out limit, so that synthesis builds the buffer trees of wide operands
# itself (the detector's LLR scale, the FIR taps) and its timing report counts
# them, instead of timing such nets unbuffered until layout.
set_max_fanout 12 [current_design]

# The domains meet only through synchronizers and asynchronous FIFOs
set_clock_groups -asynchronous -group [get_clocks clk_ch] -group [get_clocks clk_host]

# Port groups
set channel_inputs [get_ports {rst_ch_n adc_sample* read_gate write_gate sector_pulse}]
set channel_outputs [get_ports {pi_code* write_nrz* write_precomp*}]
set host_inputs [get_ports {rst_host_n apb_psel apb_penable apb_pwrite apb_paddr* apb_pwdata*
  apb_pstrb* apb_pprot* cmd_axis_tdata* cmd_axis_tvalid cmd_axis_tlast cpl_axis_tready}]
set host_outputs [get_ports {apb_prdata* apb_pready apb_pslverr cmd_axis_tready cpl_axis_tdata*
  cpl_axis_tvalid cpl_axis_tlast cpl_axis_tuser irq}]

# Port delays: the neighbour uses 40% of the cycle, at least 20 ps of launch
# delay and a 20 ps hold
set input_max_share 0.4
set output_max_share 0.4
set input_min 20
set output_min -20

set_input_delay -clock clk_ch -max [expr {$input_max_share * $channel_period}] $channel_inputs
set_input_delay -clock clk_ch -min $input_min $channel_inputs
set_output_delay -clock clk_ch -max [expr {$output_max_share * $channel_period}] $channel_outputs
set_output_delay -clock clk_ch -min $output_min $channel_outputs

set_input_delay -clock clk_host -max [expr {$input_max_share * $host_period}] $host_inputs
set_input_delay -clock clk_host -min $input_min $host_inputs
set_output_delay -clock clk_host -max [expr {$output_max_share * $host_period}] $host_outputs
set_output_delay -clock clk_host -min $output_min $host_outputs
