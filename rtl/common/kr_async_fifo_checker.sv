// Assertions for kr_async_fifo
module kr_async_fifo_checker #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned PTR_W = 5
) (
    input logic             wr_clk,
    input logic             wr_rst_n,
    input logic             wr_en,
    input logic             wr_full,
    input logic             wr_live,
    input logic             wr_flush,
    input logic [PTR_W-1:0] wr_gray_q,
    input logic [PTR_W-1:0] wr_bin_q,
    input logic [PTR_W-1:0] wr_rd_gray_s,
    input logic             rd_clk,
    input logic             rd_rst_n,
    input logic             rd_en,
    input logic             rd_empty,
    input logic             rd_live,
    input logic             rd_flush,
    input logic [PTR_W-1:0] rd_gray_q,
    input logic [PTR_W-1:0] rd_bin_q,
    input logic [PTR_W-1:0] rd_wr_gray_s
);

  function automatic logic [PTR_W-1:0] from_gray(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] value;
    value[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      value[i] = value[i+1] ^ gray[i];
    end
    return value;
  endfunction

  // Assertions sample the resets that the design uses asynchronously
  // verilator lint_off SYNCASYNCNET

  // Write side
  a_no_write_when_full :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) wr_en |-> !wr_full)
  else $error("write while full");

  a_wr_gray_one_bit :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n) !$past(
      wr_flush
  ) |-> $countones(
      wr_gray_q ^ $past(wr_gray_q)
  ) <= 1)
  else $error("write pointer changed more than one Gray bit");

  a_wr_gray_matches_bin :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
    wr_gray_q == (wr_bin_q ^ (wr_bin_q >> 1)))
  else $error("write Gray pointer out of step");

  a_wr_level :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n)
    wr_live |-> PTR_W'(wr_bin_q - from_gray(
      wr_rd_gray_s
  )) <= PTR_W'(DEPTH))
  else $error("write side holds more than DEPTH entries");

  // Read side
  a_no_read_when_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_en |-> !rd_empty)
  else $error("read while empty");

  a_rd_gray_one_bit :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) !$past(
      rd_flush
  ) |-> $countones(
      rd_gray_q ^ $past(rd_gray_q)
  ) <= 1)
  else $error("read pointer changed more than one Gray bit");

  a_rd_level :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n) rd_live |-> PTR_W'(from_gray(
      rd_wr_gray_s
  ) - rd_bin_q) <= PTR_W'(DEPTH))
  else $error("read pointer passed the write pointer");

  // verilator lint_on SYNCASYNCNET

endmodule
