// Channel reset assertions
module kr_hif_reset_checker (
    input logic clk_host,
    input logic rst_host_n,
    input logic clk_ch,
    input logic rst_ch_n,
    input logic ch_port_rst_n,
    input logic ch_core_rst_in_n,
    input logic ch_core_rst_n
);

  localparam int unsigned COUNT_W = $clog2(kr_pkg::CH_RESET_HOLD + 1);
  localparam logic [COUNT_W-1:0] HOLD = COUNT_W'(kr_pkg::CH_RESET_HOLD);

  // The host side closes its ports within a few of its cycles, about a dozen
  // channel cycles; we allow 64 channel cycles in which clk_host runs. A
  // stopped host clock holds the core reset back for as long as it stays
  // stopped, so those cycles are not counted.
  localparam int unsigned CORE_RESET_BOUND = 64;
  localparam int unsigned BOUND_W = $clog2(CORE_RESET_BOUND + 1);
  localparam logic [BOUND_W-1:0] BOUND = BOUND_W'(CORE_RESET_BOUND);

  // A host edge seen within this many channel cycles counts as a running
  // host clock. At 240 and 480 MHz one comes every two or three.
  localparam int unsigned HOST_IDLE_CYCLES = 4;

  // Edges since the synchronizer input was last released
  logic [COUNT_W-1:0] released_edges_q;

  always_ff @(posedge clk_ch or negedge ch_core_rst_in_n) begin
    if (!ch_core_rst_in_n) begin
      released_edges_q <= '0;
    end else if (released_edges_q != HOLD) begin
      released_edges_q <= released_edges_q + 1'b1;
    end
  end

  // The core leaves reset no earlier than CH_RESET_HOLD edges after release.
  // The count is only defined once the synchronizer input has been released:
  // from power-up the input can be low with no falling edge, and the count
  // then holds its power-up value up to the first edge.
  assert property (@(posedge clk_ch) disable iff (!ch_core_rst_in_n)
    ch_core_rst_n |-> released_edges_q == HOLD)
  else $error("channel core left reset %0d cycles after the release", released_edges_q);

  // and no later
  assert property (@(posedge clk_ch) disable iff (!ch_core_rst_in_n)
    released_edges_q == HOLD |-> ch_core_rst_n)
  else $error("channel core still in reset %0d cycles after the release", HOLD);

  // The core is in reset whenever the synchronizer input is
  assert property (@(posedge clk_ch) !ch_core_rst_in_n |-> !ch_core_rst_n)
  else $error("channel core out of reset while its reset input is low");

  // Host clock activity, from a host-side toggle sampled in clk_ch. The
  // channel-side flops start unknown and count nothing until the toggle has
  // passed through them.
  logic host_toggle_q;
  logic [2:0] host_toggle_seen_q;
  logic [HOST_IDLE_CYCLES-1:0] host_edge_seen_q;
  logic host_running;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) host_toggle_q <= 1'b0;
    else host_toggle_q <= !host_toggle_q;
  end

  always_ff @(posedge clk_ch) begin
    host_toggle_seen_q <= {host_toggle_seen_q[1:0], host_toggle_q};
    host_edge_seen_q <= {
      host_edge_seen_q[HOST_IDLE_CYCLES-2:0], host_toggle_seen_q[2] != host_toggle_seen_q[1]
    };
  end

  assign host_running = |host_edge_seen_q;

  // A raw reset is pending from the fall of rst_ch_n until the core is seen
  // in reset. Its cycles of a running host clock are counted.
  logic raw_pending_q;
  logic [BOUND_W-1:0] running_cycles_q;

  always_ff @(posedge clk_ch or negedge rst_ch_n) begin
    if (!rst_ch_n) raw_pending_q <= 1'b1;
    else if (!ch_core_rst_n) raw_pending_q <= 1'b0;
  end

  always_ff @(posedge clk_ch or negedge ch_core_rst_n) begin
    if (!ch_core_rst_n) running_cycles_q <= '0;
    else if (!raw_pending_q) running_cycles_q <= '0;
    else if (host_running && running_cycles_q != BOUND) running_cycles_q <= running_cycles_q + 1'b1;
  end

  // A raw reset of any length resets the core within the bound
  assert property (@(posedge clk_ch) raw_pending_q && ch_core_rst_n |-> running_cycles_q < BOUND)
  else
    $error(
        "raw channel reset not followed by a core reset in %0d channel cycles of a running clk_host",
        BOUND
    );

  // The write port is in reset from the fall of rst_ch_n until the core has
  // been in reset, and all through the core reset, so it is released no
  // earlier than the core
  logic core_reset_seen_q;

  always_ff @(posedge clk_ch or negedge rst_ch_n) begin
    if (!rst_ch_n) core_reset_seen_q <= 1'b0;
    else if (!ch_core_rst_n) core_reset_seen_q <= 1'b1;
  end

  assert property (@(posedge clk_ch) !core_reset_seen_q |-> !ch_port_rst_n)
  else $error("write port out of reset before the channel core was reset");

  assert property (@(posedge clk_ch) !ch_core_rst_n |-> !ch_port_rst_n)
  else $error("write port out of reset while the channel core is in reset");

endmodule
