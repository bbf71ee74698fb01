// Windowed Viterbi assertions
module kr_tr_viterbi_checker
  import kr_pkg::*;
(
    input logic                                                                    clk,
    input logic                                                                    rst_n,
    input logic                                                                    target_load,
    input logic [    TARGET_TAPS-1:0][          TARGET_W-1:0]                      target,
    input logic                                                                    in_valid,
    input logic                                                                    in_first,
    input logic                                                                    out_valid,
    input logic [VITERBI_LATENCY-1:0]                                              valid_q,
    input logic [ VITERBI_STATES-1:0]                                              best,
    input logic [ VITERBI_STAGES-1:0][VITERBI_HYPOTHESES-1:0][VITERBI_IDEAL_W-1:0] window_ideal
);

  if (VITERBI_LATENCY != VITERBI_STAGES + 2) begin : g_latency_mismatch
    $error("VITERBI_LATENCY must be one word of look-ahead, a branch cycle and one cycle a stage");
  end

  if (VITERBI_STEPS * VITERBI_BRANCH_MAX >= 2.0 ** VITERBI_METRIC_W) begin : g_metric_too_narrow
    $error("a window of largest branch metrics wraps the path metric");
  end

  // Every word leaves exactly VITERBI_LATENCY cycles after it came in
  property word_out_on_time;
    @(posedge clk) disable iff (!rst_n) in_valid |-> ##VITERBI_LATENCY out_valid;
  endproperty

  property word_out_only_from_word_in;
    @(posedge clk) disable iff (!rst_n) out_valid |-> $past(
        in_valid, VITERBI_LATENCY
    );
  endproperty

  // Exactly one best end state for a word about to leave
  property one_best_state;
    @(posedge clk) disable iff (!rst_n) valid_q[VITERBI_LATENCY-2] |-> $onehot(
        best
    );
  endproperty

  assert property (word_out_on_time)
  else $error("a word did not leave %0d cycles after it came in", VITERBI_LATENCY);

  assert property (word_out_only_from_word_in)
  else $error("a word left with no word %0d cycles before", VITERBI_LATENCY);

  assert property (one_best_state)
  else $error("end state search found %b", best);

  // Records. A load begins a record whose first word comes later, at least
  // two cycles after the load and after an empty cycle. Between the load and
  // that word the last record's words end and do not resume.
  logic waiting_q;
  logic empty_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q    <= 1'b0;
      empty_seen_q <= 1'b0;
    end else if (target_load) begin
      waiting_q    <= 1'b1;
      empty_seen_q <= !in_valid;
    end else if (in_valid && in_first) begin
      waiting_q    <= 1'b0;
      empty_seen_q <= 1'b0;
    end else if (!in_valid) begin
      empty_seen_q <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) in_first |-> in_valid)
  else $error("a first word with no word");

  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_first |-> waiting_q)
  else $error("a first word with no load before it");

  assert property (@(posedge clk) disable iff (!rst_n) target_load |-> !waiting_q)
  else $error("a load before the last load's first word");

  assert property (@(posedge clk) disable iff (!rst_n) target_load |=> !in_first)
  else $error("a first word in the cycle after its load");

  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_first |-> $past(!in_valid))
  else $error("a first word right after a word");

  assert property (@(posedge clk) disable iff (!rst_n)
    waiting_q && empty_seen_q && in_valid |-> in_first)
  else $error("a word of the last record after an empty cycle that followed a load");

  // Target of every window. We follow each word's record target and the
  // windows that decide valid words through the stages, and compare every
  // such stage's table with the target's ideal samples.
  typedef logic [TARGET_TAPS-1:0][TARGET_W-1:0] target_t;

  target_t loaded_q;
  target_t record_q;
  logic [VITERBI_STAGES-1:1] decides;
  target_t [VITERBI_STAGES-1:1] window_target;
  logic [VITERBI_STAGES-1:2] decides_q;
  target_t [VITERBI_STAGES-1:2] window_target_q;

  // The window in stage 1 decides the word on the port
  assign decides[1] = in_valid;
  assign window_target[1] = in_first ? loaded_q : record_q;

  for (genvar s = 2; s < VITERBI_STAGES; s++) begin : g_window
    assign decides[s] = decides_q[s];
    assign window_target[s] = window_target_q[s];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q        <= '0;
      record_q        <= '0;
      decides_q       <= '0;
      window_target_q <= '0;
    end else begin
      if (target_load) loaded_q <= target;
      if (in_valid && in_first) record_q <= loaded_q;
      decides_q       <= decides[VITERBI_STAGES-2:1];
      window_target_q <= window_target[VITERBI_STAGES-2:1];
    end
  end

  for (genvar s = 1; s < VITERBI_STAGES; s++) begin : g_stage_target
    logic table_right;

    always_comb begin
      table_right = 1'b1;
      for (int unsigned h = 0; h < VITERBI_HYPOTHESES; h++) begin
        if (window_ideal[s][h] != target_ideal(window_target[s], TARGET_TAPS'(h))) begin
          table_right = 1'b0;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) decides[s] |-> table_right)
    else $error("stage %0d decides a word on another record's target", s);
  end

  // Stage 0 hands its table on unchanged
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> window_ideal[1] == $past(
      window_ideal[0]
  ))
  else $error("stage 1 did not take the table of stage 0");

endmodule
