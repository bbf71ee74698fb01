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

# Clock-domain crossings. The domains meet only in the host interface,
# through synchronizers, handshakes and asynchronous FIFOs. The two clocks
# have no fixed phase, so no path between them is timed against the other
# clock's edges, and hold is not checked there. Each path gets a limit on its
# own delay instead, so that neither synthesis nor layout can stretch it past
# the cycles that its synchronizer allows. Without a finer rule below, a path
# gets one destination period: the first flop of a two-flop synchronizer then
# sees its input in the cycle after the change, as the reset and port logic
# counts on.
set_false_path -hold -from [get_clocks clk_host] -to [get_clocks clk_ch]
set_false_path -hold -from [get_clocks clk_ch] -to [get_clocks clk_host]
set_max_delay -ignore_clock_latency $channel_period -from [get_clocks clk_host] -to [get_clocks clk_ch]
set_max_delay -ignore_clock_latency $host_period -from [get_clocks clk_ch] -to [get_clocks clk_host]

# The finer rules name pins of the host interface that only crossings pass,
# and each keeps its source and destination clocks, so that no path inside
# one domain takes a limit.

# Gray-coded FIFO pointers, at the first stage of their synchronizers. A
# pointer steps at most once a source cycle and the destination samples once
# a cycle of its own, so the bits of one step must arrive within the shorter
# of the two periods, or a sample can mix two steps. We name the capturing
# flops, because synthesis merges a pointer's top Gray bit with its binary
# twin.
set gray_sync_inputs [get_pins u_hif.*_ptr_sync.meta_q*/D]
set_max_delay -ignore_clock_latency $channel_period \
  -from [get_clocks clk_host] -through $gray_sync_inputs -to [get_clocks clk_ch]
set_max_delay -ignore_clock_latency $channel_period \
  -from [get_clocks clk_ch] -through $gray_sync_inputs -to [get_clocks clk_host]

# FIFO storage. An entry is written at the same edge as the write pointer
# moves, and the reader takes it through its read multiplexer three
# destination edges after the pointer's first synchronizer stage has seen
# that move. One destination period from the storage flops to every reader
# (the sequencer's parser, queue and seed flops, and the completion port's
# output register) keeps two cycles of that to spare.
set fifo_storage_outputs [get_pins u_hif.*_fifo.mem*/Q*]
set_max_delay -ignore_clock_latency $channel_period \
  -from [get_clocks clk_host] -through $fifo_storage_outputs -to [get_clocks clk_ch]
set_max_delay -ignore_clock_latency $host_period \
  -from [get_clocks clk_ch] -through $fifo_storage_outputs -to [get_clocks clk_host]

# Handshake data of the register bridge. The destination captures the held
# source word two cycles after the request's first synchronizer stage has
# seen it, so the word gets one destination period.
set handshake_capture_inputs [get_pins u_hif.*_sync.dst_data*/D]
set_max_delay -ignore_clock_latency $channel_period \
  -from [get_clocks clk_host] -through $handshake_capture_inputs -to [get_clocks clk_ch]
set_max_delay -ignore_clock_latency $host_period \
  -from [get_clocks clk_ch] -through $handshake_capture_inputs -to [get_clocks clk_host]

# The raw host reset reaches the channel clock only to assert the channel
# core reset. Its rise there is held back by a host flop that the
# synchronized host reset keeps set, so this path takes no limit.
set_false_path -from [get_ports rst_host_n] -to [get_clocks clk_ch]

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
