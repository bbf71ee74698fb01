// Host side of the command stream. TREADY comes from one flop that only
// promises a FIFO entry it is sure of. After a channel reset the rest of the
// interrupted packet is accepted and dropped up to and including TLAST.
module kr_hif_cmd
  import kr_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              host_open_q,
    input  logic              host_ch_reset,
    input  logic [AXIS_W-1:0] cmd_axis_tdata,
    input  logic              cmd_axis_tvalid,
    output logic              cmd_axis_tready,
    input  logic              cmd_axis_tlast,
    output logic              cmd_fifo_wr_en,
    output logic [  AXIS_W:0] cmd_fifo_wr_data,
    input  logic              cmd_fifo_full,
    input  logic              cmd_fifo_almost_full,
    output logic              cmd_dropping_q,
    output logic              cmd_packet_event,
    output logic              cmd_drop_event
);

  logic cmd_in_packet_q;
  logic cmd_handshake;
  logic cmd_push;
  logic cmd_drop_beat;
  logic cmd_in_packet_next;
  logic cmd_dropping_next;
  logic cmd_room_next;
  logic cmd_ready_next;

  assign cmd_handshake = cmd_axis_tvalid && cmd_axis_tready;
  assign cmd_push = cmd_handshake && !cmd_dropping_q;
  assign cmd_drop_beat = cmd_handshake && cmd_dropping_q;

  // Packet boundary tracking over pushed and dropped beats alike
  assign cmd_in_packet_next = cmd_handshake ? !cmd_axis_tlast : cmd_in_packet_q;

  always_comb begin
    cmd_dropping_next = cmd_dropping_q;
    if (host_open_q && host_ch_reset) begin
      cmd_dropping_next = cmd_in_packet_next;
    end else if (cmd_drop_beat && cmd_axis_tlast) begin
      cmd_dropping_next = 1'b0;
    end
  end

  // At least one free entry after this cycle's push
  assign cmd_room_next  = !cmd_fifo_full && !(cmd_fifo_almost_full && cmd_push);
  assign cmd_ready_next = host_open_q && !host_ch_reset && (cmd_dropping_next || cmd_room_next);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_in_packet_q <= 1'b0;
      cmd_dropping_q  <= 1'b0;
      cmd_axis_tready <= 1'b0;
    end else begin
      cmd_in_packet_q <= cmd_in_packet_next;
      cmd_dropping_q  <= cmd_dropping_next;
      cmd_axis_tready <= cmd_ready_next;
    end
  end

  assign cmd_fifo_wr_en   = cmd_push;
  assign cmd_fifo_wr_data = {cmd_axis_tlast, cmd_axis_tdata};
  assign cmd_packet_event = cmd_push && cmd_axis_tlast;
  assign cmd_drop_event   = cmd_drop_beat;

endmodule
