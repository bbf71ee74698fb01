// Proof harness for the asynchronous FIFO at its smallest depth
// One word, picked freely as it is written, is the only one that carries a
// one. We number the writes and the reads, and the read with the picked number
// must return the one while every other read returns zero. Both clocks are free.
module kr_async_fifo_proof #(
    parameter int unsigned DEPTH = 2
) (
    input logic wr_clk,
    input logic wr_en,
    input logic rd_clk,
    input logic rd_en,
    input logic track_pick
);

  localparam int unsigned COUNT_W = $clog2(DEPTH) + 2;

  logic wr_rst_n = 1'b0;
  logic rd_rst_n = 1'b0;
  logic wr_data;
  logic wr_full;
  logic wr_almost_full;
  logic wr_empty;
  logic wr_live;
  logic wr_peer_up;
  logic rd_data;
  logic rd_empty;
  logic rd_live;
  logic rd_peer_up;

  kr_async_fifo #(
      .WIDTH(1),
      .DEPTH(DEPTH)
  ) u_fifo (
      .wr_clk(wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_en(wr_en),
      .wr_data(wr_data),
      .wr_full(wr_full),
      .wr_almost_full(wr_almost_full),
      .wr_empty(wr_empty),
      .wr_live(wr_live),
      .wr_peer_up(wr_peer_up),
      .rd_clk(rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_en(rd_en),
      .rd_data(rd_data),
      .rd_empty(rd_empty),
      .rd_live(rd_live),
      .rd_peer_up(rd_peer_up)
  );

  // Each side leaves reset at its first clock edge and stays out of it

  always_ff @(posedge wr_clk) begin
    wr_rst_n <= 1'b1;
  end

  always_ff @(posedge rd_clk) begin
    rd_rst_n <= 1'b1;
  end

  // Numbered writes
  logic               push;
  logic               picked;
  logic               picked_q;
  logic [COUNT_W-1:0] push_count_q;
  logic [COUNT_W-1:0] picked_index_q;

  assign push    = wr_en && !wr_full;
  assign picked  = push && track_pick && !picked_q;
  assign wr_data = picked;

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      picked_q <= 1'b0;
      push_count_q <= '0;
      picked_index_q <= '0;
    end else begin
      if (push) begin
        push_count_q <= push_count_q + 1'b1;
      end
      if (picked) begin
        picked_q <= 1'b1;
        picked_index_q <= push_count_q;
      end
    end
  end

  // Numbered reads
  logic               pop;
  logic               popped_q;
  logic [COUNT_W-1:0] pop_count_q;
  logic               expect_one;

  assign pop = rd_en && !rd_empty;
  assign expect_one = picked_q && !popped_q && (pop_count_q == picked_index_q);

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      popped_q <= 1'b0;
      pop_count_q <= '0;
    end else if (pop) begin
      pop_count_q <= pop_count_q + 1'b1;
      if (expect_one) begin
        popped_q <= 1'b1;
      end
    end
  end

  // Properties
  always_comb begin
    if (wr_rst_n && rd_rst_n) begin
      assert (COUNT_W'(push_count_q - pop_count_q) <= COUNT_W'(DEPTH));
      if (pop) begin
        assert (rd_data == expect_one);
      end
    end
  end

endmodule
