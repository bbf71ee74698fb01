// Assertions for kr_handshake_sync
module kr_handshake_sync_checker #(
    parameter int unsigned WIDTH = 32
) (
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_valid,
    input logic             src_ready,
    input logic [WIDTH-1:0] src_data,
    input logic             src_req_q,
    input logic             src_ack_s,
    input logic [WIDTH-1:0] src_data_q,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic             dst_valid,
    input logic             dst_ready,
    input logic [WIDTH-1:0] dst_data,
    input logic             dst_ack_q
);

  // Assertions sample the resets that the design uses asynchronously
  // verilator lint_off SYNCASYNCNET

  // Source side
  a_src_valid_held :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
    src_valid && !src_ready |=> src_valid && $stable(
      src_data
  ))
  else $error("source word withdrawn before it was taken");

  a_req_held_until_ack :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
    src_req_q && !src_ack_s |=> src_req_q && $stable(
      src_data_q
  ))
  else $error("request dropped or changed before its acknowledge");

  a_no_req_during_ack :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) $rose(
      src_req_q
  ) |-> !$past(
      src_ack_s
  ))
  else $error("request raised while the previous acknowledge was high");

  // Destination side
  a_dst_valid_held :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n)
    dst_valid && !dst_ready |=> dst_valid && $stable(
      dst_data
  ))
  else $error("destination word dropped before it was taken");

  a_dst_busy_while_valid :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_valid |-> dst_ack_q)
  else $error("acknowledge low while a word is held");

  // verilator lint_on SYNCASYNCNET

endmodule
