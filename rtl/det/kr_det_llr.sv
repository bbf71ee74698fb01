// Extrinsic LLR and hard decision of one bit from the backward metrics, the
// branch metrics and the forward metrics of its step, six cycles later. The
// forward metrics arrive one cycle after the rest, straight from their RAM and
// already relative to their state 0. The backward metrics are made relative
// here, which is exact while their spread stays below half the modulo range.
module kr_det_llr
  import kr_pkg::*;
#(
    parameter  int unsigned LLR_W    = 6,
    localparam int unsigned STATES   = 16,
    localparam int unsigned BRANCHES = 32,
    localparam int unsigned BM_W     = 10,
    localparam int unsigned METRIC_W = 12
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     step_valid,
    input  logic        [  STATES-1:0][METRIC_W-1:0] alpha_relative,
    input  logic        [  STATES-1:0][METRIC_W-1:0] beta,
    input  logic        [BRANCHES-1:0][    BM_W-1:0] branch_metric,
    input  logic signed [   LLR_W-1:0]               apriori,
    output logic signed [   LLR_W-1:0]               llr_q,
    output logic                                     hard_q
);

  localparam int unsigned SUM_W = METRIC_W + 2;
  localparam int unsigned POST_W = SUM_W + 1;
  localparam int unsigned HALF = BRANCHES / 2;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_SIZE = HALF / GROUPS;
  localparam int signed LLR_MAX = (1 << (LLR_W - 1)) - 1;

  typedef logic signed [METRIC_W-1:0] relative_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [POST_W-1:0] post_t;

  function automatic sum_t larger(input sum_t a, input sum_t b);
    return (a >= b) ? a : b;
  endfunction

  // Stage valids
  logic valid_l1;
  logic valid_l2;
  logic valid_l3;
  logic valid_l4;
  logic valid_l5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_l1 <= 1'b0;
      valid_l2 <= 1'b0;
      valid_l3 <= 1'b0;
      valid_l4 <= 1'b0;
      valid_l5 <= 1'b0;
    end else begin
      valid_l1 <= step_valid;
      valid_l2 <= valid_l1;
      valid_l3 <= valid_l2;
      valid_l4 <= valid_l3;
      valid_l5 <= valid_l4;
    end
  end

  // Backward metrics relative to state 0, plus the branch metrics
  relative_t   [  STATES-1:0] beta_relative;
  sum_t        [BRANCHES-1:0] partial_l1;
  logic signed [   LLR_W-1:0] apriori_l1;

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      beta_relative[s] = relative_t'(beta[s] - beta[0]);
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid) begin
      for (int j = 0; j < BRANCHES; j++) begin
        partial_l1[j] <= sum_t'(beta_relative[j&(STATES-1)]) + sum_t'($signed(branch_metric[j]));
      end
      apriori_l1 <= apriori;
    end
  end

  // Forward metrics added in
  sum_t        [BRANCHES-1:0] sum_l2;
  logic signed [   LLR_W-1:0] apriori_l2;

  always_ff @(posedge clk) begin
    if (valid_l1) begin
      for (int j = 0; j < BRANCHES; j++) begin
        sum_l2[j] <= sum_t'(relative_t'(alpha_relative[j>>1])) + partial_l1[j];
      end
      apriori_l2 <= apriori_l1;
    end
  end

  // Maxima over bit 0 (even branches) and bit 1 (odd branches), two levels a stage
  sum_t        [GROUPS-1:0] zero_l3;
  sum_t        [GROUPS-1:0] one_l3;
  logic signed [ LLR_W-1:0] apriori_l3;

  always_ff @(posedge clk) begin
    if (valid_l2) begin
      for (int g = 0; g < GROUPS; g++) begin
        zero_l3[g] <= larger(
            larger(
                sum_l2[2*GROUP_SIZE*g], sum_l2[2*GROUP_SIZE*g+2]
            ),
            larger(
                sum_l2[2*GROUP_SIZE*g+4], sum_l2[2*GROUP_SIZE*g+6])
        );
        one_l3[g] <= larger(
            larger(
                sum_l2[2*GROUP_SIZE*g+1], sum_l2[2*GROUP_SIZE*g+3]
            ),
            larger(
                sum_l2[2*GROUP_SIZE*g+5], sum_l2[2*GROUP_SIZE*g+7])
        );
      end
      apriori_l3 <= apriori_l2;
    end
  end

  sum_t                    zero_l4;
  sum_t                    one_l4;
  logic signed [LLR_W-1:0] apriori_l4;

  always_ff @(posedge clk) begin
    if (valid_l3) begin
      zero_l4    <= larger(larger(zero_l3[0], zero_l3[1]), larger(zero_l3[2], zero_l3[3]));
      one_l4     <= larger(larger(one_l3[0], one_l3[1]), larger(one_l3[2], one_l3[3]));
      apriori_l4 <= apriori_l3;
    end
  end

  // Posterior and extrinsic
  post_t posterior_l5;
  post_t extrinsic_l5;

  always_ff @(posedge clk) begin
    if (valid_l4) begin
      posterior_l5 <= post_t'(zero_l4) - post_t'(one_l4);
      extrinsic_l5 <= post_t'(zero_l4) - post_t'(one_l4) - (post_t'(apriori_l4) <<< 1);
    end
  end

  // Extrinsic halved with rounding away from zero, then clipped
  post_t halved_l5;

  assign halved_l5 = (extrinsic_l5 + ((extrinsic_l5 > 0) ? post_t'(1) : post_t'(0))) >>> 1;

  always_ff @(posedge clk) begin
    if (valid_l5) begin
      if (halved_l5 > post_t'(LLR_MAX)) begin
        llr_q <= LLR_W'(LLR_MAX);
      end else if (halved_l5 < -post_t'(LLR_MAX)) begin
        llr_q <= -LLR_W'(LLR_MAX);
      end else begin
        llr_q <= halved_l5[LLR_W-1:0];
      end
      hard_q <= posterior_l5 < 0;
    end
  end

endmodule
