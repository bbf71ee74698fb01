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

  # The domains meet only through synchronizers and asynchronous FIFOs, whose
  # own constraints are their Gray-coded pointers and two-flop stages
  set_clock_groups -asynchronous -group [get_clocks clk_ch] -group [get_clocks clk_host]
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
  if {[llength $inputs] > 0} {
    set_input_delay -clock $clock -max [expr {$input_max_share * $period}] $inputs
    set_input_delay -clock $clock -min $input_min $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock $clock -max [expr {$output_max_share * $period}] $outputs
    set_output_delay -clock $clock -min $output_min $outputs
  }
}
