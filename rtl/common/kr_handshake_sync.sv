// Four-phase request/acknowledge crossing of one data word. The source holds
// req with the word until it sees ack, and the destination holds ack from the
// capture until req has fallen and its user has taken the word. After a
// destination reset the destination acknowledges, but drops, a request it
// finds still high. A source reset must last at least three destination
// cycles, so that a request already seen is answered before the source
// samples ack again.
module kr_handshake_sync #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             src_clk,
    input  logic             src_rst_n,
    input  logic             src_valid,
    output logic             src_ready,
    input  logic [WIDTH-1:0] src_data,
    input  logic             dst_clk,
    input  logic             dst_rst_n,
    output logic             dst_valid,
    input  logic             dst_ready,
    output logic [WIDTH-1:0] dst_data
);

  // Source side
  logic             src_req_q;
  logic [WIDTH-1:0] src_data_q;
  logic             src_ack_s;
  logic             dst_ack_q;

  kr_cdc_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_ack_sync (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    (dst_ack_q),
      .q    (src_ack_s)
  );

  assign src_ready = !src_req_q && !src_ack_s;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_req_q <= 1'b0;
    end else if (src_valid && src_ready) begin
      src_req_q <= 1'b1;
    end else if (src_req_q && src_ack_s) begin
      src_req_q <= 1'b0;
    end
  end

  always_ff @(posedge src_clk) begin
    if (src_valid && src_ready) begin
      src_data_q <= src_data;
    end
  end

  // Destination side
  logic dst_req_s;
  logic dst_armed_q;
  logic dst_capture;

  kr_cdc_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_req_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (src_req_q),
      .q    (dst_req_s)
  );

  assign dst_capture = dst_armed_q && !dst_ack_q && dst_req_s;

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_armed_q <= 1'b0;
      dst_ack_q   <= 1'b0;
      dst_valid   <= 1'b0;
    end else if (!dst_armed_q) begin
      dst_ack_q   <= dst_req_s;
      dst_armed_q <= !dst_req_s;
    end else if (dst_capture) begin
      dst_ack_q <= 1'b1;
      dst_valid <= 1'b1;
    end else if (dst_ack_q) begin
      if (dst_valid && dst_ready) begin
        dst_valid <= 1'b0;
      end
      if (!dst_req_s && (!dst_valid || dst_ready)) begin
        dst_ack_q <= 1'b0;
      end
    end
  end

  // The source word has been stable for two destination cycles here
  always_ff @(posedge dst_clk) begin
    if (dst_capture) begin
      dst_data <= src_data_q;
    end
  end

endmodule
