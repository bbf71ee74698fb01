// Proof harness for the path metrics of the add-compare-select
// We prove a pairwise bound that is inductive on its own. Two states whose
// newest k bits differ have metrics within k branch ranges of each other,
// because their predecessors differ in k-1 bits only. At k = 4 this is the
// spread bound of the detector bank specification, section Path-metric
// arithmetic. The harness proves the induction step on the RTL: every start
// vector that meets the bound gives next metrics that meet it, for any
// branch metrics within one range. The start vector of a step is the reset or
// cleared vector (all zero, checked here too), a loaded vector (from a warm-up
// recursion of the same kind, so assumed to meet the bound) or the previous
// step's metrics, so the bound holds at every step.
module kr_det_acs_proof #(
    parameter int unsigned LLR_W    = 7,
    parameter bit          BACKWARD = 1'b0
) (
    input logic                     clk,
    input logic        [11:0]       base,
    input logic        [15:0][12:0] offset,
    input logic        [31:0][ 9:0] branch_metric,
    input logic signed [ 9:0]       branch_base
);

  localparam int unsigned STATES = 16;
  localparam int unsigned BRANCHES = 32;
  localparam int unsigned METRIC_W = 12;
  localparam int unsigned OFFSET_W = METRIC_W + 1;
  localparam int unsigned LLR_MAX = (1 << (LLR_W - 1)) - 1;
  localparam int BM_RANGE = 255 + 2 * LLR_MAX;
  localparam int BM_LOWEST = -(255 + int'(LLR_MAX));
  localparam int BM_HIGHEST = int'(LLR_MAX);
  localparam int SPREAD_MAX = 4 * BM_RANGE;

  // A start vector that meets the bound is state 0's metric plus an offset
  // per state. Stating it so keeps the modulo arithmetic out of the
  // assumption, which the solvers otherwise take far longer over.
  logic [STATES-1:0][METRIC_W-1:0] load_metric;
  logic [STATES-1:0][METRIC_W-1:0] start_metric;
  logic [STATES-1:0][METRIC_W-1:0] metric_q;

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      load_metric[s] = base + METRIC_W'(offset[s]);
    end
  end

  kr_det_acs #(
      .LLR_W(LLR_W),
      .BACKWARD(BACKWARD)
  ) u_acs (
      .clk(clk),
      .rst_n(1'b1),
      .step_valid(1'b1),
      .step_init_zero(1'b0),
      .step_init_load(1'b1),
      .step_clear(1'b0),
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

  // Offsets are compared modulo 2^13, which is exact while they stay within
  // four branch ranges of state 0's
  function automatic logic offsets_within(input logic [STATES-1:0][OFFSET_W-1:0] value,
                                          input int first, input int second);
    logic [OFFSET_W-1:0] bound;
    bound = OFFSET_W'(separation(first, second) * BM_RANGE);
    return (value[first] - value[second] <= bound) && (value[second] - value[first] <= bound);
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

  // The metrics are the result of a step from the second cycle on
  logic stepped_q = 1'b0;

  always_ff @(posedge clk) begin
    stepped_q <= 1'b1;
  end

  // Branch metrics of one step lie in one branch range, and the start vector
  // meets the bound
  always_comb begin
    for (int j = 0; j < BRANCHES; j++) begin
      assume (int'($signed(branch_metric[j])) >= int'(branch_base));
      assume (int'($signed(branch_metric[j])) <= int'(branch_base) + BM_RANGE);
      assume (int'($signed(branch_metric[j])) >= BM_LOWEST);
      assume (int'($signed(branch_metric[j])) <= BM_HIGHEST);
    end
    assume (offset[0] == '0);
    for (int s = 0; s < STATES; s++) begin
      for (int t = s + 1; t < STATES; t++) begin
        assume (offsets_within(offset, s, t));
      end
    end
  end

  // The all-zero vector meets the bound, and every step keeps it and the
  // spread bound that it implies
  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      for (int t = s + 1; t < STATES; t++) begin
        assert (within_bound('0, s, t));
        if (stepped_q) begin
          assert (within_bound(metric_q, s, t));
          assert (relative(metric_q, s) - relative(metric_q, t) <= WIDE_W'(SPREAD_MAX));
          assert (relative(metric_q, t) - relative(metric_q, s) <= WIDE_W'(SPREAD_MAX));
        end
      end
    end
  end

endmodule
