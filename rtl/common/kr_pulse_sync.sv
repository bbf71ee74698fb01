// Pulse crossing by toggle. The source sends at most one toggle every
// HOLD_CYCLES source cycles and merges pulses that arrive closer than that,
// so the destination never misses a toggle as long as HOLD_CYCLES source
// cycles cover more than one destination cycle. A source reset can return
// the toggle to zero and give one extra pulse at the destination, so the
// user ignores pulses while the source is known to be in reset.
module kr_pulse_sync #(
    parameter int unsigned HOLD_CYCLES = 4
) (
    input  logic src_clk,
    input  logic src_rst_n,
    input  logic src_pulse,
    input  logic dst_clk,
    input  logic dst_rst_n,
    output logic dst_pulse
);

  localparam int unsigned HOLD_W = $clog2(HOLD_CYCLES + 1);

  // Source toggle with spacing
  logic              src_toggle_q;
  logic              src_pending_q;
  logic [HOLD_W-1:0] src_hold_q;
  logic              src_send;

  assign src_send = (src_pulse || src_pending_q) && (src_hold_q == '0);

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_toggle_q  <= 1'b0;
      src_pending_q <= 1'b0;
      src_hold_q    <= '0;
    end else begin
      if (src_send) begin
        src_toggle_q <= ~src_toggle_q;
      end
      src_pending_q <= (src_pulse || src_pending_q) && !src_send;
      if (src_send) begin
        src_hold_q <= HOLD_W'(HOLD_CYCLES - 1);
      end else if (src_hold_q != '0) begin
        src_hold_q <= src_hold_q - 1'b1;
      end
    end
  end

  // Destination edge detect
  logic       dst_toggle_s;
  logic       dst_toggle_q;
  logic [2:0] dst_armed_q;

  kr_cdc_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_toggle_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (src_toggle_q),
      .q    (dst_toggle_s)
  );

  // The first sampled level after a destination reset is taken as the
  // starting point, not as a pulse
  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_toggle_q <= 1'b0;
      dst_armed_q  <= '0;
      dst_pulse    <= 1'b0;
    end else begin
      dst_toggle_q <= dst_toggle_s;
      dst_armed_q  <= {dst_armed_q[1:0], 1'b1};
      dst_pulse    <= dst_armed_q[2] && (dst_toggle_s != dst_toggle_q);
    end
  end

endmodule
