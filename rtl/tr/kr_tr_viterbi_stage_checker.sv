// Windowed Viterbi stage assertions
module kr_tr_viterbi_stage_checker
  import kr_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic [  VITERBI_STATES-1:0][VITERBI_METRIC_W-1:0] metric,
    input logic [4*VITERBI_STATES-1:0][  VITERBI_PAIR_W-1:0] pair
);

  localparam int unsigned WIDE_W = VITERBI_METRIC_W + 1;
  localparam int unsigned PAIR_MAX = 2 * VITERBI_BRANCH_MAX;
  localparam int unsigned SETTLE_CYCLES = VITERBI_STAGES + 2;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  logic pair_too_large;
  logic metric_wraps;
  logic [SETTLE_W-1:0] settle_q;
  logic settled;

  // The stage's data flops have no reset, so after a reset they hold what
  // they held before until the first windows have run through every stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (settle_q != SETTLE_W'(SETTLE_CYCLES)) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign settled = settle_q == SETTLE_W'(SETTLE_CYCLES);

  // The metric bound rests on every two-step branch metric staying within its
  // bound, and is checked directly as well
  always_comb begin
    logic [VITERBI_PAIR_W-1:0] largest_pair;
    pair_too_large = 1'b0;
    metric_wraps   = 1'b0;
    largest_pair   = '0;
    for (int unsigned p = 0; p < 4 * VITERBI_STATES; p++) begin
      if (pair[p] > VITERBI_PAIR_W'(PAIR_MAX)) pair_too_large = 1'b1;
      if (pair[p] > largest_pair) largest_pair = pair[p];
    end
    for (int unsigned u = 0; u < VITERBI_STATES; u++) begin
      if ((WIDE_W'(metric[u]) + WIDE_W'(largest_pair)) >> VITERBI_METRIC_W != 0) begin
        metric_wraps = 1'b1;
      end
    end
  end

  property pair_bounded;
    @(posedge clk) disable iff (!rst_n) settled && !$isunknown(
        pair
    ) |-> !pair_too_large;
  endproperty

  property metric_in_range;
    @(posedge clk) disable iff (!rst_n) settled && !$isunknown(
        {metric, pair}
    ) |-> !metric_wraps;
  endproperty

  assert property (pair_bounded)
  else $error("a two-step branch metric above %0d", PAIR_MAX);

  assert property (metric_in_range)
  else $error("a path metric would wrap");

endmodule
