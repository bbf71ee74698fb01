// Asynchronous FIFO with Gray-coded pointers and a flop array written in the
// write clock. Each side has its own reset. A side that sees its peer go down
// clears its pointers and acknowledges, and a side leaving reset waits for
// that acknowledgement, so a reset of either side empties the FIFO on both.
// The write side shows full and the read side empty until both are up.
module kr_async_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 16
) (
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_en,
    input  logic [WIDTH-1:0] wr_data,
    output logic             wr_full,
    output logic             wr_almost_full,
    output logic             wr_empty,
    output logic             wr_live,
    output logic             wr_peer_up,
    input  logic             rd_clk,
    input  logic             rd_rst_n,
    input  logic             rd_en,
    output logic [WIDTH-1:0] rd_data,
    output logic             rd_empty,
    output logic             rd_live,
    output logic             rd_peer_up
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = ADDR_W + 1;
  localparam logic [PTR_W-1:0] LEVEL_FULL = PTR_W'(DEPTH);
  localparam logic [PTR_W-1:0] LEVEL_ALMOST_FULL = PTR_W'(DEPTH - 1);

  function automatic logic [PTR_W-1:0] to_gray(input logic [PTR_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  function automatic logic [PTR_W-1:0] from_gray(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] value;
    value[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      value[i] = value[i+1] ^ gray[i];
    end
    return value;
  endfunction

  logic [WIDTH-1:0] mem           [DEPTH];

  logic             wr_up_q;
  logic             wr_ack_q;
  logic             rd_up_q;
  logic             rd_ack_q;
  logic [PTR_W-1:0] wr_gray_q;
  logic [PTR_W-1:0] rd_gray_q;

  // Write side peer state
  logic             wr_peer_ack_s;
  logic             wr_peer_ack_q;
  logic             wr_flush;

  kr_cdc_sync #(
      .WIDTH      (2),
      .RESET_VALUE(2'b10)
  ) u_wr_peer_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    ({rd_up_q, rd_ack_q}),
      .q    ({wr_peer_up, wr_peer_ack_s})
  );

  assign wr_flush = !wr_peer_up;
  assign wr_live  = wr_up_q && wr_peer_up;

  // The extra acknowledge stage lets the peer pointer synchronizer settle
  // before this side starts to use it
  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_peer_ack_q <= 1'b0;
      wr_up_q       <= 1'b0;
      wr_ack_q      <= 1'b0;
    end else begin
      wr_peer_ack_q <= wr_peer_ack_s;
      if (wr_peer_ack_q) begin
        wr_up_q <= 1'b1;
      end
      wr_ack_q <= wr_flush;
    end
  end

  // Write pointer and flags
  logic [PTR_W-1:0] wr_bin_q;
  logic [PTR_W-1:0] wr_bin_next;
  logic [PTR_W-1:0] wr_rd_gray_s;
  logic [PTR_W-1:0] wr_level_next;
  logic             wr_full_q;
  logic             wr_almost_full_q;
  logic             wr_empty_q;
  logic             wr_push;

  kr_cdc_sync #(
      .WIDTH      (PTR_W),
      .RESET_VALUE('0)
  ) u_rd_ptr_sync (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_gray_q),
      .q    (wr_rd_gray_s)
  );

  assign wr_push       = wr_en && wr_live && !wr_full_q;
  assign wr_bin_next   = wr_bin_q + PTR_W'(wr_push);
  assign wr_level_next = wr_bin_next - from_gray(wr_rd_gray_s);

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_bin_q         <= '0;
      wr_gray_q        <= '0;
      wr_full_q        <= 1'b0;
      wr_almost_full_q <= 1'b0;
      wr_empty_q       <= 1'b1;
    end else if (wr_flush) begin
      wr_bin_q         <= '0;
      wr_gray_q        <= '0;
      wr_full_q        <= 1'b0;
      wr_almost_full_q <= 1'b0;
      wr_empty_q       <= 1'b1;
    end else begin
      wr_bin_q         <= wr_bin_next;
      wr_gray_q        <= to_gray(wr_bin_next);
      wr_full_q        <= (wr_level_next == LEVEL_FULL);
      wr_almost_full_q <= (wr_level_next >= LEVEL_ALMOST_FULL);
      wr_empty_q       <= (wr_level_next == '0);
    end
  end

  assign wr_full        = !wr_live || wr_full_q;
  assign wr_almost_full = !wr_live || wr_almost_full_q;
  assign wr_empty       = wr_live && wr_empty_q;

  // Storage
  always_ff @(posedge wr_clk) begin
    if (wr_push) begin
      mem[wr_bin_q[ADDR_W-1:0]] <= wr_data;
    end
  end

  // Read side peer state
  logic rd_peer_ack_s;
  logic rd_peer_ack_q;
  logic rd_flush;

  kr_cdc_sync #(
      .WIDTH      (2),
      .RESET_VALUE(2'b10)
  ) u_rd_peer_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    ({wr_up_q, wr_ack_q}),
      .q    ({rd_peer_up, rd_peer_ack_s})
  );

  assign rd_flush = !rd_peer_up;
  assign rd_live  = rd_up_q && rd_peer_up;

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_peer_ack_q <= 1'b0;
      rd_up_q       <= 1'b0;
      rd_ack_q      <= 1'b0;
    end else begin
      rd_peer_ack_q <= rd_peer_ack_s;
      if (rd_peer_ack_q) begin
        rd_up_q <= 1'b1;
      end
      rd_ack_q <= rd_flush;
    end
  end

  // Read pointer and flags
  logic [PTR_W-1:0] rd_bin_q;
  logic [PTR_W-1:0] rd_bin_next;
  logic [PTR_W-1:0] rd_wr_gray_s;
  logic             rd_empty_q;
  logic             rd_pop;

  kr_cdc_sync #(
      .WIDTH      (PTR_W),
      .RESET_VALUE('0)
  ) u_wr_ptr_sync (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_gray_q),
      .q    (rd_wr_gray_s)
  );

  assign rd_pop      = rd_en && rd_live && !rd_empty_q;
  assign rd_bin_next = rd_bin_q + PTR_W'(rd_pop);

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_bin_q   <= '0;
      rd_gray_q  <= '0;
      rd_empty_q <= 1'b1;
    end else if (rd_flush) begin
      rd_bin_q   <= '0;
      rd_gray_q  <= '0;
      rd_empty_q <= 1'b1;
    end else begin
      rd_bin_q   <= rd_bin_next;
      rd_gray_q  <= to_gray(rd_bin_next);
      rd_empty_q <= (from_gray(rd_wr_gray_s) == rd_bin_next);
    end
  end

  assign rd_empty = !rd_live || rd_empty_q;

  // Entries are read two read cycles after their pointer crossed
  assign rd_data  = mem[rd_bin_q[ADDR_W-1:0]];

endmodule
