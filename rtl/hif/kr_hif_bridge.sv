// Channel side of the register bridge. A request word from the host is
// presented to the sequencer until it is taken, and its response is sent
// back. Requests that reach us while the host domain is in reset, and
// responses to requests that were in flight when it reset, are dropped so
// that a new host access never receives an old answer.
module kr_hif_bridge
  import kr_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     host_down,
    input  logic     req_dst_valid,
    output logic     req_dst_ready,
    input  reg_req_t req_dst_data,
    output logic     rsp_src_valid,
    input  logic     rsp_src_ready,
    output reg_rsp_t rsp_src_data,
    output logic     hif_seq_reg_valid,
    input  logic     seq_hif_reg_ready,
    output reg_req_t hif_seq_reg_req,
    input  logic     seq_hif_rsp_valid,
    input  reg_rsp_t seq_hif_rsp
);

  logic bridge_outstanding_q;
  logic bridge_stale_q;
  logic bridge_busy;
  logic bridge_accept;
  logic bridge_issue_done;
  logic bridge_rsp_keep;

  assign bridge_busy = hif_seq_reg_valid || bridge_outstanding_q || rsp_src_valid;
  assign req_dst_ready = !bridge_busy;
  assign bridge_accept = req_dst_valid && req_dst_ready;
  assign bridge_issue_done = hif_seq_reg_valid && seq_hif_reg_ready;
  assign bridge_rsp_keep = bridge_outstanding_q && seq_hif_rsp_valid && !bridge_stale_q &&
      !host_down;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hif_seq_reg_valid    <= 1'b0;
      bridge_outstanding_q <= 1'b0;
      bridge_stale_q       <= 1'b0;
      rsp_src_valid        <= 1'b0;
    end else begin
      if (bridge_accept) begin
        hif_seq_reg_valid <= !host_down;
      end else if (bridge_issue_done) begin
        hif_seq_reg_valid <= 1'b0;
      end

      if (bridge_issue_done) begin
        bridge_outstanding_q <= 1'b1;
      end else if (seq_hif_rsp_valid) begin
        bridge_outstanding_q <= 1'b0;
      end

      if (bridge_accept) begin
        bridge_stale_q <= 1'b0;
      end else if (host_down && (hif_seq_reg_valid || bridge_outstanding_q)) begin
        bridge_stale_q <= 1'b1;
      end

      if (bridge_rsp_keep) begin
        rsp_src_valid <= 1'b1;
      end else if (rsp_src_ready) begin
        rsp_src_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bridge_accept) begin
      hif_seq_reg_req <= req_dst_data;
    end
  end

  always_ff @(posedge clk) begin
    if (bridge_rsp_keep) begin
      rsp_src_data <= seq_hif_rsp;
    end
  end

endmodule
