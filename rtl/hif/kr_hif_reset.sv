// Reset qualification for the host interface. A raw channel reset, however
// short, sets a request that is synchronized into the host clock; the host
// side closes its ports, and only then is the channel core reset granted, so
// no transfer is ever taken by channel logic in reset. The write port is held
// in reset from the raw reset until the core leaves reset. The ports reopen
// once the channel is back and both FIFOs are empty.
module kr_hif_reset (
    input  logic clk_host,
    input  logic rst_host_n,
    input  logic clk_ch,
    input  logic rst_ch_n,
    input  logic cmd_fifo_live,
    input  logic cmd_fifo_empty,
    input  logic cpl_fifo_live,
    input  logic cpl_fifo_empty,
    input  logic cmd_port_ready,
    output logic host_rst_n,
    output logic ch_core_rst_n,
    output logic ch_port_rst_n,
    output logic host_settled,
    output logic host_ch_reset,
    output logic host_open_q,
    output logic host_ch_down_q,
    output logic host_ch_down_event
);

  // Host reset
  kr_reset_sync u_host_reset_sync (
      .clk       (clk_host),
      .rst_n     (rst_host_n),
      .sync_rst_n(host_rst_n)
  );

  // Channel reset request. Any low pulse on rst_ch_n sets it at once, and it
  // holds until the core has been seen in reset with the raw reset released.
  // A pulse too short for the host clock to see still resets the whole
  // channel this way.
  logic ch_reset_req_q;
  logic ch_core_seen;
  logic ch_raw_released;

  // The release is seen through its own synchronizer, because the port reset
  // itself is only ever used as an asynchronous reset
  kr_cdc_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ch_release_sync (
      .clk  (clk_ch),
      .rst_n(rst_ch_n),
      .d    (1'b1),
      .q    (ch_raw_released)
  );

  always_ff @(posedge clk_ch or negedge rst_ch_n) begin
    if (!rst_ch_n) begin
      ch_reset_req_q <= 1'b1;
    end else if (ch_core_seen && ch_raw_released) begin
      ch_reset_req_q <= 1'b0;
    end
  end

  // Channel reset request seen in the host clock. It reads as asserted until
  // the synchronizer has refilled after a host reset, so the grant below
  // never lets the channel out of reset early. The host side counts as
  // settled only once a request left from a joint power-up has had time to
  // clear, about two host cycles on the channel side and two through the
  // synchronizer, so that power-up does not look like a channel reset.
  localparam int unsigned SETTLE_CYCLES = 5;

  logic [SETTLE_CYCLES-1:0] host_settled_q;

  kr_cdc_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_ch_reset_sync (
      .clk  (clk_host),
      .rst_n(host_rst_n),
      .d    (ch_reset_req_q),
      .q    (host_ch_reset)
  );

  always_ff @(posedge clk_host or negedge host_rst_n) begin
    if (!host_rst_n) begin
      host_settled_q <= '0;
    end else begin
      host_settled_q <= {host_settled_q[SETTLE_CYCLES-2:0], 1'b1};
    end
  end

  assign host_settled = host_settled_q[SETTLE_CYCLES-1];

  // Port state. The request clears while the core still counts out its
  // release hold, so the ports also wait for the core itself to be out of
  // reset, or a register access would be lost in the crossing.
  logic host_core_up;
  logic host_close;
  logic host_reopen;
  logic host_grant_q;

  assign host_close = host_open_q && host_ch_reset;
  assign host_reopen = !host_open_q && host_settled && !host_ch_reset && host_core_up &&
      cmd_fifo_live && cmd_fifo_empty && cpl_fifo_live && cpl_fifo_empty;
  assign host_ch_down_event = host_settled && host_ch_reset && !host_ch_down_q;

  always_ff @(posedge clk_host or negedge host_rst_n) begin
    if (!host_rst_n) begin
      host_open_q    <= 1'b0;
      host_ch_down_q <= 1'b0;
      host_grant_q   <= 1'b1;
    end else begin
      if (host_close) begin
        host_open_q <= 1'b0;
      end else if (host_reopen) begin
        host_open_q <= 1'b1;
      end
      if (host_ch_down_event) begin
        host_ch_down_q <= 1'b1;
      end else if (host_reopen) begin
        host_ch_down_q <= 1'b0;
      end
      host_grant_q <= host_ch_reset && !host_open_q && !cmd_port_ready;
    end
  end

  // Channel resets. The core reset asserts only once the host side has
  // closed its ports or is itself in reset.
  logic ch_core_rst_in_n;

  assign ch_core_rst_in_n = !ch_reset_req_q || (!host_grant_q && rst_host_n);

  // The core's release is held back CH_RESET_HOLD cycles in all after the
  // synchronizer input rises. The PI code returns to its reset value when the
  // core enters reset, and the short cycle that follows must fall inside it.
  localparam int unsigned HOLD_STAGES = kr_pkg::CH_RESET_HOLD - 3;

  logic ch_core_sync_rst_n;
  logic [HOLD_STAGES-1:0] ch_core_hold_q;
  logic ch_core_release_q;

  kr_reset_sync u_ch_core_reset_sync (
      .clk       (clk_ch),
      .rst_n     (ch_core_rst_in_n),
      .sync_rst_n(ch_core_sync_rst_n)
  );

  // A copy of the core reset, used as data only
  logic ch_core_up_q;

  always_ff @(posedge clk_ch or negedge ch_core_rst_in_n) begin
    if (!ch_core_rst_in_n) begin
      ch_core_hold_q    <= '0;
      ch_core_release_q <= 1'b0;
      ch_core_up_q      <= 1'b0;
    end else begin
      ch_core_hold_q    <= {ch_core_hold_q[HOLD_STAGES-2:0], ch_core_sync_rst_n};
      ch_core_release_q <= ch_core_hold_q[HOLD_STAGES-1];
      ch_core_up_q      <= ch_core_hold_q[HOLD_STAGES-1];
    end
  end

  // The core reset also follows its input level through a gate. In silicon
  // the flop's clear already does this, but a simulator applies the clear
  // only on a falling edge, and the input, a decode of flops, can be low from
  // power-up with no edge. The release flop would then keep its power-up
  // value up to the first clk_ch edge and let the core take that edge out of
  // reset. The flop alone still times the release.
  assign ch_core_rst_n = ch_core_release_q && ch_core_rst_in_n;

  kr_cdc_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_core_up_sync (
      .clk  (clk_host),
      .rst_n(host_rst_n),
      .d    (ch_core_up_q),
      .q    (host_core_up)
  );

  // The core's reset as the channel clock sees it, for the request above
  kr_cdc_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ch_core_seen_sync (
      .clk  (clk_ch),
      .rst_n(rst_ch_n),
      .d    (!ch_core_sync_rst_n),
      .q    (ch_core_seen)
  );

  // Write port reset. The request asserts it at once, even for a pulse
  // shorter than a clk_ch cycle, and it is released with the core reset. The
  // request clears only while the core is in reset, so the two terms never
  // change together and the port never runs while a core reset can still
  // clear the formatter flops in front of it.
  assign ch_port_rst_n = !ch_reset_req_q && ch_core_rst_n;

endmodule
