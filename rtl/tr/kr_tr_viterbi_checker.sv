// Windowed Viterbi assertions
module kr_tr_viterbi_checker
  import kr_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       target_load,
    input logic                       in_valid,
    input logic                       out_valid,
    input logic [VITERBI_LATENCY-1:0] valid_q,
    input logic [ VITERBI_STATES-1:0] best
);

  localparam int unsigned LOAD_QUIET_BEFORE = VITERBI_STAGES - 3;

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

  // A target load must find no window in flight
  property load_after_windows;
    @(posedge clk) disable iff (!rst_n) in_valid |-> !target_load [* LOAD_QUIET_BEFORE + 1];
  endproperty

  property load_before_windows;
    @(posedge clk) disable iff (!rst_n) target_load |=> !in_valid;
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

  assert property (load_after_windows)
  else $error("target loaded within %0d cycles of a word", LOAD_QUIET_BEFORE);

  assert property (load_before_windows)
  else $error("a word in the cycle after a target load");

  assert property (one_best_state)
  else $error("end state search found %b", best);

endmodule
