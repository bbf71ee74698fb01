// Assertions of the LDPC decoder: posterior hazards, stream handshakes, round protocol
module kr_ldpc_checker
  import kr_pkg::*;
  import kr_code_pkg::*;
#(
    parameter  int unsigned LLR_W   = 6,
    parameter  int unsigned DEC_CPC = 2,
    localparam int unsigned WORDS   = CODE_CIRCS / DEC_CPC,
    localparam int unsigned WORD_W  = $clog2(WORDS),
    localparam int unsigned LAYER_W = $clog2(CODE_ROWS)
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         sched_ldpc_start,
    input logic                                         sched_ldpc_abort,
    input logic                                         ldpc_sched_busy,
    input logic                                         ldpc_sched_done,
    input logic                                         ldpc_sched_converged,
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
    input logic [DEC_CPC-1:0][   WORD_W-1:0]            post_read_addr_early,
    input logic [DEC_CPC-1:0]                           post_write_en,
    input logic [DEC_CPC-1:0][   WORD_W-1:0]            post_write_addr_early,
    input logic [LAYER_W-1:0]                           read_layer,
    input logic                                         parity_en,
    input logic                                         parity_first,
    input logic                                         parity_last,
    input logic [        2:0]                           parity_iter,
    input logic [DEC_CPC-1:0]                           parity_slot_valid,
    input logic [DEC_CPC-1:0][CIRC_BITS-1:0]            parity_hd,
    input logic                                         change_en,
    input logic [        2:0]                           change_iter,
    input logic [DEC_CPC-1:0]                           hd_changed
);

  localparam int unsigned SHORT_SLOT = SHORT_CIRC % DEC_CPC;
  localparam logic [WORD_W-1:0] SHORT_WORD = WORD_W'(SHORT_CIRC / DEC_CPC);
  localparam int unsigned ITERS = 1 << 3;

  // Layers of the base matrix that hold the shortened circulant
  function automatic logic [CODE_ROWS-1:0] short_rows();
    shortint shifts[CODE_ROWS][CODE_COLS];
    logic [CODE_ROWS-1:0] rows;
    shifts = BASE_SHIFT;
    for (int row = 0; row < int'(CODE_ROWS); row++) begin
      rows[row] = shifts[row][SHORT_CIRC] >= 0;
    end
    return rows;
  endfunction

  localparam logic [CODE_ROWS-1:0] SHORT_ROWS = short_rows();

  // Posterior addresses of the access cycle. The RAMs take them a cycle
  // ahead of their enables and register them, and so do we.
  logic [DEC_CPC-1:0][WORD_W-1:0] post_read_addr;
  logic [DEC_CPC-1:0][WORD_W-1:0] post_write_addr;

  always_ff @(posedge clk) begin
    post_read_addr  <= post_read_addr_early;
    post_write_addr <= post_write_addr_early;
  end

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

  // Shortened circulant: its posterior is never read in a layer or an output
  // pass and never written by an update, whatever its load data held
  logic short_layer_read;

  assign short_layer_read = issue_update && (|post_read_en) && SHORT_ROWS[read_layer];

  a_short_never_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      post_read_en[SHORT_SLOT] |-> post_read_addr[SHORT_SLOT] != SHORT_WORD)
  else $error("posterior of the shortened circulant read");

  a_short_never_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      post_write_en[SHORT_SLOT] |-> post_write_addr[SHORT_SLOT] != SHORT_WORD)
  else $error("posterior of the shortened circulant written by an update");

  c_short_layer_read :
  cover property (@(posedge clk) disable iff (!rst_n) short_layer_read);

  // Syndrome of every iteration, kept here from the hard decisions as each
  // layer reads them, apart from the decoder's own early-stop tracking
  logic [CIRC_BITS-1:0] parity;
  logic [CIRC_BITS-1:0] parity_q;
  logic [ITERS-1:0][LAYER_W:0] layers_checked_q;
  logic [ITERS-1:0] syndrome_fail_q;
  logic [ITERS-1:0] changed_q;
  logic converged_done;

  always_comb begin
    parity = parity_first ? '0 : parity_q;
    for (int slot = 0; slot < int'(DEC_CPC); slot++) begin
      if (parity_slot_valid[slot]) begin
        parity ^= parity_hd[slot];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q         <= '0;
      layers_checked_q <= '0;
      syndrome_fail_q  <= '0;
      changed_q        <= '0;
    end else if (sched_ldpc_start && !ldpc_sched_busy) begin
      layers_checked_q <= '0;
      syndrome_fail_q  <= '0;
      changed_q        <= '0;
    end else begin
      if (parity_en) begin
        parity_q <= parity;
        if (parity_last) begin
          layers_checked_q[parity_iter] <= layers_checked_q[parity_iter] + 1'b1;
          syndrome_fail_q[parity_iter]  <= syndrome_fail_q[parity_iter] || (|parity);
        end
      end
      if (change_en && (|hd_changed)) begin
        changed_q[change_iter] <= 1'b1;
      end
    end
  end

  assign converged_done = ldpc_sched_done && ldpc_sched_converged;

  a_converged_zero_syndrome :
  assert property (@(posedge clk) disable iff (!rst_n)
      converged_done |-> layers_checked_q[ldpc_sched_iters] == (LAYER_W + 1)'(CODE_ROWS) &&
      !syndrome_fail_q[ldpc_sched_iters] && !changed_q[ldpc_sched_iters])
  else
    $error(
        "converged after iteration %0d: %0d layers checked, parity failed %0b, changed %0b",
        ldpc_sched_iters,
        layers_checked_q[ldpc_sched_iters],
        syndrome_fail_q[ldpc_sched_iters],
        changed_q[ldpc_sched_iters]
    );

  c_converged_after_several :
  cover property (@(posedge clk) disable iff (!rst_n) converged_done && ldpc_sched_iters >= 3'd2);

  // Hits of the two covers above, for tests that must show they were reached
  int unsigned short_layer_reads_q;
  int unsigned converged_rounds_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_layer_reads_q <= 0;
      converged_rounds_q  <= 0;
    end else begin
      if (short_layer_read) begin
        short_layer_reads_q <= short_layer_reads_q + 1;
      end
      if (converged_done && ldpc_sched_iters >= 3'd2) begin
        converged_rounds_q <= converged_rounds_q + 1;
      end
    end
  end

  // A test run with +ldpc_covers fails if either check was never reached in any decoder. The hits
  // are summed over every instance, because a decoder that got no late round is no fault, and the
  // last checker to report decides.
  initial kr_ldpc_cover_pkg::checkers++;

  final begin
    if ($test$plusargs("ldpc_covers")) begin
      $display("%m: %0d reads in layers with circulant 171, %0d rounds converged late",
               short_layer_reads_q, converged_rounds_q);
      kr_ldpc_cover_pkg::short_layer_reads += short_layer_reads_q;
      kr_ldpc_cover_pkg::converged_rounds += converged_rounds_q;
      kr_ldpc_cover_pkg::reported++;
      if (kr_ldpc_cover_pkg::reported == kr_ldpc_cover_pkg::checkers &&
          (kr_ldpc_cover_pkg::short_layer_reads == 0 || kr_ldpc_cover_pkg::converged_rounds == 0)) begin
        $display("FAIL kr_ldpc_checker: a shortened-circulant or syndrome cover never fired");
      end
    end
  end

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
