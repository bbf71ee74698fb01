// One radix-2 add-compare-select step per cycle over the 16-state trellis.
// Metrics are kept modulo 2^METRIC_W and compared by the sign of their
// difference, which is exact while the spread stays within SPREAD_MAX (see
// the detector bank specification, section Path-metric arithmetic). A step starts
// from the held metrics, from all zero, or from a vector loaded from outside.
// The held metrics can also be cleared ahead of a step, so that a step starts
// from all zero without a select in its own cycle.
module kr_det_acs
  import kr_pkg::*;
#(
    parameter  int unsigned LLR_W      = 6,
    parameter  bit          BACKWARD   = 1'b0,
    localparam int unsigned STATES     = 16,
    localparam int unsigned BRANCHES   = 32,
    localparam int unsigned BM_W       = 10,
    localparam int unsigned METRIC_W   = 12,
    localparam int unsigned LLR_MAX    = (1 << (LLR_W - 1)) - 1,
    localparam int unsigned BM_RANGE   = 255 + 2 * LLR_MAX,
    // verilator lint_off UNUSEDPARAM
    // Read by the bound checker
    localparam int unsigned SPREAD_MAX = 4 * BM_RANGE
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              step_valid,
    input  logic                              step_init_zero,
    input  logic                              step_init_load,
    input  logic                              step_clear,
    input  logic [  STATES-1:0][METRIC_W-1:0] load_metric,
    input  logic [BRANCHES-1:0][    BM_W-1:0] branch_metric,
    output logic [  STATES-1:0][METRIC_W-1:0] start_metric,
    output logic [  STATES-1:0][METRIC_W-1:0] metric_q
);

  // Compare margin of the modulo arithmetic
  if (5 * BM_RANGE >= (1 << (METRIC_W - 1))) begin : g_width_check
    $error("path metric width too small for the branch metric range");
  end

  always_comb begin
    if (step_init_zero) begin
      start_metric = '0;
    end else if (step_init_load) begin
      start_metric = load_metric;
    end else begin
      start_metric = metric_q;
    end
  end

  // Candidates of each state: branch pair and the metrics they start from
  logic [STATES-1:0][METRIC_W-1:0] metric_next;

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      int branch0;
      int branch1;
      int from0;
      int from1;
      logic [METRIC_W-1:0] candidate0;
      logic [METRIC_W-1:0] candidate1;
      logic [METRIC_W-1:0] difference;
      if (BACKWARD) begin
        branch0 = 2 * s;
        branch1 = 2 * s + 1;
        from0   = branch0 & (STATES - 1);
        from1   = branch1 & (STATES - 1);
      end else begin
        branch0 = s;
        branch1 = s + STATES;
        from0   = branch0 >> 1;
        from1   = branch1 >> 1;
      end
      candidate0 = start_metric[from0] + METRIC_W'($signed(branch_metric[branch0]));
      candidate1 = start_metric[from1] + METRIC_W'($signed(branch_metric[branch1]));
      difference = candidate0 - candidate1;
      metric_next[s] = difference[METRIC_W-1] ? candidate1 : candidate0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      metric_q <= '0;
    end else if (step_clear) begin
      metric_q <= '0;
    end else if (step_valid) begin
      metric_q <= metric_next;
    end
  end

endmodule
