// Windowed Viterbi stage assertions
module kr_tr_viterbi_stage_checker
  import kr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [VITERBI_STATES-1:0][VITERBI_METRIC_W-1:0] metric,
    input logic [VITERBI_STEPS_PER_STAGE-1:0][VITERBI_HYPOTHESES-1:0][VITERBI_BRANCH_W-1:0] branch_q
);

  localparam int unsigned WIDE_W = VITERBI_METRIC_W + 2;
  localparam int unsigned SETTLE_CYCLES = VITERBI_STAGES + 2;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  logic branch_too_large;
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

  // The metric bound rests on every branch metric staying within its bound
  always_comb begin
    branch_too_large = 1'b0;
    metric_wraps = 1'b0;
    for (int unsigned step = 0; step < VITERBI_STEPS_PER_STAGE; step++) begin
      for (int unsigned h = 0; h < VITERBI_HYPOTHESES; h++) begin
        if (branch_q[step][h] > VITERBI_BRANCH_W'(VITERBI_BRANCH_MAX)) branch_too_large = 1'b1;
      end
    end
    for (int unsigned u = 0; u < VITERBI_STATES; u++) begin
      logic [WIDE_W-1:0] largest;
      largest = WIDE_W'(metric[u]);
      for (int unsigned step = 0; step < VITERBI_STEPS_PER_STAGE; step++) begin
        logic [VITERBI_BRANCH_W-1:0] step_largest;
        step_largest = '0;
        for (int unsigned h = 0; h < VITERBI_HYPOTHESES; h++) begin
          if (branch_q[step][h] > step_largest) step_largest = branch_q[step][h];
        end
        largest = largest + WIDE_W'(step_largest);
      end
      if (largest >> VITERBI_METRIC_W != 0) metric_wraps = 1'b1;
    end
  end

  property branch_bounded;
    @(posedge clk) disable iff (!rst_n) settled && !$isunknown(
        branch_q
    ) |-> !branch_too_large;
  endproperty

  property metric_in_range;
    @(posedge clk) disable iff (!rst_n) settled && !$isunknown(
        {metric, branch_q}
    ) |-> !metric_wraps;
  endproperty

  assert property (branch_bounded)
  else $error("a branch metric above %0d", VITERBI_BRANCH_MAX);

  assert property (metric_in_range)
  else $error("a path metric would wrap");

endmodule
