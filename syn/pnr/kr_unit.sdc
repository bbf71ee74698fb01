# Krafla-RDC unit constraints for synthesis and layout, in picoseconds

# Periods as in the top-level constraints, where the channel period is
# derived from the 2083 ps word period
set channel_period 2046
set host_period 4167

# Clocks. A channel unit has one clock port, clk. The host interface has
# clk_host and clk_ch, and the asynchronous FIFO wr_clk on the host side and
# rd_clk on the channel side, as the host interface instantiates it.
set channel_clock_port [get_ports -quiet {clk clk_ch rd_clk}]
set host_clock_port [get_ports -quiet {clk_host wr_clk}]
create_clock -name clk_ch -period $channel_period $channel_clock_port
if {[llength $host_clock_port] > 0} {
  create_clock -name clk_host -period $host_period $host_clock_port

  # Clock-domain crossings. The two clocks have no fixed phase, so no path
  # between them is timed against the other clock's edges, and hold is not
  # checked there. Each path gets a limit on its own delay instead, so that
  # layout cannot stretch it past the cycles that its synchronizer allows.
  # Without a finer rule below, a path gets one destination period: the first
  # flop of a two-flop synchronizer then sees its input in the cycle after
  # the change, as the reset and port logic counts on.
  set_false_path -hold -from [get_clocks clk_host] -to [get_clocks clk_ch]
  set_false_path -hold -from [get_clocks clk_ch] -to [get_clocks clk_host]
  set_max_delay -ignore_clock_latency $channel_period -from [get_clocks clk_host] -to [get_clocks clk_ch]
  set_max_delay -ignore_clock_latency $host_period -from [get_clocks clk_ch] -to [get_clocks clk_host]

  # The finer rules name pins that only crossings pass, and each keeps its
  # source and destination clocks, so that no path inside one domain takes a
  # limit. A rule whose pins are missing would vanish, so the layout report
  # counts each kind of crossing.

  # Gray-coded FIFO pointers, at the first stage of their synchronizers. A
  # pointer steps at most once a source cycle and the destination samples
  # once a cycle of its own, so the bits of one step must arrive within the
  # shorter of the two periods, or a sample can mix two steps. We name the
  # capturing flops, because synthesis merges a pointer's top Gray bit with
  # its binary twin.
  set gray_sync_inputs [get_pins -quiet *_ptr_sync.meta_q*/D]
  if {[llength $gray_sync_inputs] > 0} {
    set_max_delay -ignore_clock_latency $channel_period \
      -from [get_clocks clk_host] -through $gray_sync_inputs -to [get_clocks clk_ch]
    set_max_delay -ignore_clock_latency $channel_period \
      -from [get_clocks clk_ch] -through $gray_sync_inputs -to [get_clocks clk_host]
  }

  # FIFO storage. An entry is written at the same edge as the write pointer
  # moves, and the reader takes it through its read multiplexer three
  # destination edges after the pointer's first synchronizer stage has seen
  # that move. One destination period from the storage flops to every reader
  # keeps two cycles of that to spare.
  set fifo_storage_outputs [get_pins -quiet *mem*/Q*]
  if {[llength $fifo_storage_outputs] > 0} {
    set_max_delay -ignore_clock_latency $channel_period \
      -from [get_clocks clk_host] -through $fifo_storage_outputs -to [get_clocks clk_ch]
    set_max_delay -ignore_clock_latency $host_period \
      -from [get_clocks clk_ch] -through $fifo_storage_outputs -to [get_clocks clk_host]
  }

  # Handshake data. The destination captures the held source word two cycles
  # after the request's first synchronizer stage has seen it, so the word
  # gets one destination period.
  set handshake_capture_inputs [get_pins -quiet *_sync.dst_data*/D]
  if {[llength $handshake_capture_inputs] > 0} {
    set_max_delay -ignore_clock_latency $channel_period \
      -from [get_clocks clk_host] -through $handshake_capture_inputs -to [get_clocks clk_ch]
    set_max_delay -ignore_clock_latency $host_period \
      -from [get_clocks clk_ch] -through $handshake_capture_inputs -to [get_clocks clk_host]
  }

  # The raw host reset reaches the channel clock only to assert the channel
  # core reset. Its rise there is held back by a host flop that the
  # synchronized host reset keeps set, so this path takes no limit.
  set host_reset_port [get_ports -quiet rst_host_n]
  if {[llength $host_reset_port] > 0} {
    set_false_path -from $host_reset_port -to [get_clocks clk_ch]
  }
}

set_max_fanout 12 [current_design]

# Port domains. In a two-clock unit the channel side is named after it.
set clock_ports [concat $channel_clock_port $host_clock_port]
set data_ports {}
foreach port [all_inputs] {
  if {[lsearch -exact $clock_ports $port] < 0} {
    lappend data_ports $port
  }
}
set data_ports [concat $data_ports [all_outputs]]
set channel_ports {}
set host_ports {}
foreach port $data_ports {
  set name [get_name $port]
  if {[llength $host_clock_port] == 0
      || [regexp {^(rst_ch_n|ch_|hif_seq_|seq_hif_|rd_)} $name]} {
    lappend channel_ports $port
  } else {
    lappend host_ports $port
  }
}

# Port delays: the neighbour uses 40% of the cycle, at least 20 ps of launch
# delay and a 20 ps hold
set input_max_share 0.4
set output_max_share 0.4
set input_min 20
set output_min -20

# The neighbours launch and capture our ports with flops on the same clock
# tree, so every port delay counts from the clock at one of our own flops
# (the first by name that is not a RAM) rather than from the ideal edge.
# Counted from the edge, each input would look early by the whole tree delay
# and the hold repair would pad every input by that much. Until the tree is
# built the clock is ideal, and both give the same delays.
proc unit_reference_pin {clock} {
  set flops {}
  foreach pin [all_registers -clock $clock -edge_triggered -clock_pins] {
    # Before mapping a register has no library cell to ask. The clock is
    # ideal then, so any register will do, but an error here would drop
    # every port delay below.
    set cell [get_cells -of_objects $pin]
    if {[catch {get_property [get_lib_cells -of_objects $cell] is_memory} memory]} {
      set memory 0
    }
    if {!$memory} {
      lappend flops [get_full_name $pin]
    }
  }
  if {[llength $flops] == 0} {
    return {}
  }
  return [get_pins [lindex [lsort $flops] 0]]
}

foreach {clock period ports} [list clk_ch $channel_period $channel_ports clk_host $host_period $host_ports] {
  set inputs {}
  set outputs {}
  foreach port $ports {
    if {[get_property $port direction] eq "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  if {[llength $inputs] + [llength $outputs] == 0} {
    continue
  }
  set reference {}
  set reference_pin [unit_reference_pin $clock]
  if {[llength $reference_pin] > 0} {
    set reference [list -reference_pin $reference_pin]
  }
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock {*}$reference -max [expr {$input_max_share * $period}] $inputs
    set_input_delay -clock $clock {*}$reference -min $input_min $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock {*}$reference -max [expr {$output_max_share * $period}] $outputs
    set_output_delay -clock $clock {*}$reference -min $output_min $outputs
  }
}
