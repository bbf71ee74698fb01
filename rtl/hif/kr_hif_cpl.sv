// Host side of the completion stream. Beats leave from an output register
// that holds each beat until it is taken. When a channel reset cuts a packet
// that has started on the port, the beat on offer is finished and one
// closing beat with TLAST and TUSER set and zero data follows.
module kr_hif_cpl
  import kr_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              host_open_q,
    input  logic              host_ch_reset,
    input  logic              cpl_fifo_empty,
    input  logic [  AXIS_W:0] cpl_fifo_rd_data,
    output logic              cpl_fifo_rd_en,
    output logic [AXIS_W-1:0] cpl_axis_tdata,
    output logic              cpl_axis_tvalid,
    input  logic              cpl_axis_tready,
    output logic              cpl_axis_tlast,
    output logic              cpl_axis_tuser,
    output logic              cpl_first_event,
    output logic              cpl_cut_event
);

  logic cpl_started_q;
  logic cpl_cut_pending_q;
  logic cpl_port_in_packet_q;
  logic cpl_can_load;
  logic cpl_pop;
  logic cpl_load_close;
  logic cpl_handshake;

  assign cpl_can_load = !cpl_axis_tvalid || cpl_axis_tready;
  assign cpl_pop = cpl_can_load && host_open_q && !host_ch_reset && !cpl_cut_pending_q &&
      !cpl_fifo_empty;
  assign cpl_load_close = cpl_can_load && cpl_cut_pending_q;
  assign cpl_handshake = cpl_axis_tvalid && cpl_axis_tready;

  // Packet state: started in the output register, and started on the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_axis_tvalid      <= 1'b0;
      cpl_axis_tlast       <= 1'b0;
      cpl_axis_tuser       <= 1'b0;
      cpl_started_q        <= 1'b0;
      cpl_cut_pending_q    <= 1'b0;
      cpl_port_in_packet_q <= 1'b0;
    end else begin
      if (cpl_pop) begin
        cpl_axis_tvalid <= 1'b1;
        cpl_axis_tlast  <= cpl_fifo_rd_data[AXIS_W];
        cpl_axis_tuser  <= 1'b0;
        cpl_started_q   <= !cpl_fifo_rd_data[AXIS_W];
      end else if (cpl_load_close) begin
        cpl_axis_tvalid <= 1'b1;
        cpl_axis_tlast  <= 1'b1;
        cpl_axis_tuser  <= 1'b1;
        cpl_started_q   <= 1'b0;
      end else if (cpl_axis_tready) begin
        cpl_axis_tvalid <= 1'b0;
      end

      if (host_open_q && host_ch_reset) begin
        cpl_cut_pending_q <= cpl_started_q;
      end else if (cpl_load_close) begin
        cpl_cut_pending_q <= 1'b0;
      end

      if (cpl_handshake) begin
        cpl_port_in_packet_q <= !cpl_axis_tlast;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_pop) begin
      cpl_axis_tdata <= cpl_fifo_rd_data[AXIS_W-1:0];
    end else if (cpl_load_close) begin
      cpl_axis_tdata <= '0;
    end
  end

  assign cpl_fifo_rd_en  = cpl_pop;
  assign cpl_first_event = cpl_handshake && !cpl_port_in_packet_q;
  assign cpl_cut_event   = cpl_load_close;

endmodule
