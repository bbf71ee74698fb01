// Assertions of the LDPC decoder: posterior hazards, stream handshakes, round protocol
module kr_ldpc_checker
  import kr_pkg::*;
#(
    parameter  int unsigned LLR_W   = 6,
    parameter  int unsigned DEC_CPC = 2,
    localparam int unsigned WORDS   = CODE_CIRCS / DEC_CPC,
    localparam int unsigned WORD_W  = $clog2(WORDS)
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         sched_ldpc_start,
    input logic                                         sched_ldpc_abort,
    input logic                                         ldpc_sched_busy,
    input logic                                         ldpc_sched_done,
    input logic [        2:0]                           ldpc_sched_iters,
    input logic                                         ldpc_ilv_load_req,
    input logic                                         ilv_ldpc_load_valid,
    input logic [        7:0]                           ilv_ldpc_load_circ,
    input logic                                         ldpc_ilv_export_valid,
    input logic [        7:0]                           ldpc_ilv_export_circ,
    input logic [DEC_CPC-1:0][CIRC_BITS-1:0][LLR_W-1:0] ldpc_ilv_export_llr,
    input logic                                         ilv_ldpc_export_ready,
    input logic                                         ldpc_sched_hd_valid,
    input logic [        7:0]                           ldpc_sched_hd_circ,
    input logic [DEC_CPC-1:0][CIRC_BITS-1:0]            ldpc_sched_hd,
    input logic                                         sched_ldpc_hd_ready,
    input logic                                         issue_update,
    input logic                                         stop_writes,
    input logic [DEC_CPC-1:0]                           post_read_en,
    input logic [DEC_CPC-1:0][   WORD_W-1:0]            post_read_addr,
    input logic [DEC_CPC-1:0]                           post_write_en,
    input logic [DEC_CPC-1:0][   WORD_W-1:0]            post_write_addr
);

  // Posterior words read for an update and not yet written back
  logic [DEC_CPC-1:0][WORDS-1:0] in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else if (stop_writes || !ldpc_sched_busy) begin
      in_flight_q <= '0;
    end else begin
      for (int slot = 0; slot < int'(DEC_CPC); slot++) begin
        if (post_write_en[slot]) begin
          in_flight_q[slot][post_write_addr[slot]] <= 1'b0;
        end
        if (post_read_en[slot] && issue_update) begin
          in_flight_q[slot][post_read_addr[slot]] <= 1'b1;
        end
      end
    end
  end

  for (genvar slot = 0; slot < int'(DEC_CPC); slot++) begin : g_hazard
    a_no_read_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        post_read_en[slot] |-> !in_flight_q[slot][post_read_addr[slot]])
    else
      $error(
          "posterior word %0d of slot %0d read while its update is in flight",
          post_read_addr[slot],
          slot
      );
  end

  // Streams hold until taken
  a_export_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_ilv_export_valid && !ilv_ldpc_export_ready && !sched_ldpc_abort |=>
      ldpc_ilv_export_valid && $stable(
      ldpc_ilv_export_circ
  ) && $stable(
      ldpc_ilv_export_llr
  ))
  else $error("export beat changed before it was taken");

  a_hd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_sched_hd_valid && !sched_ldpc_hd_ready && !sched_ldpc_abort |=>
      ldpc_sched_hd_valid && $stable(
      ldpc_sched_hd_circ
  ) && $stable(
      ldpc_sched_hd
  ))
  else $error("hard-decision beat changed before it was taken");

  a_one_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(ldpc_ilv_export_valid && ldpc_sched_hd_valid))
  else $error("export and hard-decision streams valid together");

  // Round protocol
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sched_ldpc_start |-> !ldpc_sched_busy)
  else $error("start while busy");

  a_load_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) ilv_ldpc_load_valid |-> ldpc_ilv_load_req)
  else $error("load beat outside the load request");

  a_load_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      ilv_ldpc_load_valid |-> (int'(ilv_ldpc_load_circ) % int'(DEC_CPC)) == 0 &&
      ilv_ldpc_load_circ < 8'(CODE_CIRCS))
  else $error("bad load beat index %0d", ilv_ldpc_load_circ);

  a_done_in_round :
  assert property (@(posedge clk) disable iff (!rst_n) ldpc_sched_done |-> $past(ldpc_sched_busy))
  else $error("done outside a round");

  a_iters_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_sched_done |-> ldpc_sched_iters >= 3'd1 && ldpc_sched_iters <= 3'(LOCAL_ITERS_MAX))
  else $error("iteration count %0d out of range", ldpc_sched_iters);

  a_outputs_in_round :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ldpc_ilv_export_valid || ldpc_sched_hd_valid || ldpc_ilv_load_req) |-> ldpc_sched_busy)
  else $error("decoder output outside a round");

  // Extrinsic values stay in the symmetric range
  logic export_at_min_code;

  always_comb begin
    export_at_min_code = 1'b0;
    for (int slot = 0; slot < int'(DEC_CPC); slot++) begin
      for (int lane = 0; lane < int'(CIRC_BITS); lane++) begin
        export_at_min_code |= ldpc_ilv_export_llr[slot][lane] == {1'b1, {(LLR_W - 1) {1'b0}}};
      end
    end
  end

  a_export_symmetric :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_ilv_export_valid |-> !export_at_min_code)
  else $error("extrinsic at the unused most negative code");

endmodule
