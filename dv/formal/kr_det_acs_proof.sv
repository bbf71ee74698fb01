// Proof harness for the path metrics of the add-compare-select
// We prove a pairwise bound that is inductive on its own. Two states whose
// newest k bits differ have metrics within k branch ranges of each other,
// because their predecessors differ in k-1 bits only. At k = 4 this is the
// spread bound of the detector bank specification, section Path-metric
// arithmetic. A loaded vector comes from a warm-up recursion of the same kind,
// so it is assumed to meet the same bound.
module kr_det_acs_proof #(
    parameter int unsigned LLR_W    = 7,
    parameter bit          BACKWARD = 1'b0
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     step_valid,
    input logic                     step_init_zero,
    input logic                     step_init_load,
    input logic                     step_clear,
    input logic        [15:0][11:0] load_metric,
    input logic        [31:0][ 9:0] branch_metric,
    input logic signed [ 9:0]       branch_base
);

  localparam int unsigned STATES = 16;
  localparam int unsigned BRANCHES = 32;
  localparam int unsigned METRIC_W = 12;
  localparam int unsigned LLR_MAX = (1 << (LLR_W - 1)) - 1;
  localparam int BM_RANGE = 255 + 2 * LLR_MAX;
  localparam int BM_LOWEST = -(255 + int'(LLR_MAX));
  localparam int BM_HIGHEST = int'(LLR_MAX);
  localparam int SPREAD_MAX = 4 * BM_RANGE;

  logic [STATES-1:0][METRIC_W-1:0] start_metric;
  logic [STATES-1:0][METRIC_W-1:0] metric_q;

  kr_det_acs #(
      .LLR_W(LLR_W),
      .BACKWARD(BACKWARD)
  ) u_acs (
      .clk(clk),
      .rst_n(rst_n),
      .step_valid(step_valid),
      .step_init_zero(step_init_zero),
      .step_init_load(step_init_load),
      .step_clear(step_clear),
      .load_metric(load_metric),
      .branch_metric(branch_metric),
      .start_metric(start_metric),
      .metric_q(metric_q)
  );

  // Number of recursion steps that separate two states. The newest bit is
  // bit 0 going forward and bit 3 going backward.
  function automatic int separation(input int first, input int second);
    int differ;
    int steps;
    differ = first ^ second;
    steps  = 0;
    for (int bit_index = 0; bit_index < 4; bit_index++) begin
      if (!BACKWARD && (differ & (1 << bit_index)) != 0) begin
        steps = bit_index + 1;
      end
      if (BACKWARD && (differ & (1 << (3 - bit_index))) != 0) begin
        steps = bit_index + 1;
      end
    end
    return steps;
  endfunction

  // Metrics are read as integers relative to state 0, which is exact while the
  // bound holds. Comparing the relative values keeps a wrapped pair from
  // passing.
  localparam int unsigned WIDE_W = METRIC_W + 2;

  function automatic logic signed [WIDE_W-1:0] relative(
      input logic [STATES-1:0][METRIC_W-1:0] metric, input int state);
    logic signed [METRIC_W-1:0] difference;
    difference = metric[state] - metric[0];
    return WIDE_W'(difference);
  endfunction

  function automatic logic within_bound(input logic [STATES-1:0][METRIC_W-1:0] metric,
                                        input int first, input int second);
    logic signed [WIDE_W-1:0] difference;
    logic signed [WIDE_W-1:0] bound;
    difference = relative(metric, first) - relative(metric, second);
    bound = WIDE_W'(separation(first, second) * BM_RANGE);
    return (difference <= bound) && (difference >= -bound);
  endfunction

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // Branch metrics of one step lie in one branch range, and loads meet the bound
  always_comb begin
    assume (rst_n == !first_q);
    for (int j = 0; j < BRANCHES; j++) begin
      assume (int'($signed(branch_metric[j])) >= int'(branch_base));
      assume (int'($signed(branch_metric[j])) <= int'(branch_base) + BM_RANGE);
      assume (int'($signed(branch_metric[j])) >= BM_LOWEST);
      assume (int'($signed(branch_metric[j])) <= BM_HIGHEST);
    end
    if (step_init_load) begin
      for (int s = 0; s < STATES; s++) begin
        for (int t = 0; t < STATES; t++) begin
          assume (within_bound(load_metric, s, t));
        end
      end
    end
  end

  // Pairwise bound, and the spread bound that it implies
  always_comb begin
    if (rst_n) begin
      for (int s = 0; s < STATES; s++) begin
        for (int t = 0; t < STATES; t++) begin
          assert (within_bound(metric_q, s, t));
          assert (relative(metric_q, s) - relative(metric_q, t) <= WIDE_W'(SPREAD_MAX));
        end
      end
    end
  end

endmodule
