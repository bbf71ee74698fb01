// One stage of the windowed Viterbi: two trellis steps of one window
//
// The branch metrics of the stage's two samples are registered a cycle ahead
// of the add-compare-select. The two steps are taken as one radix-4 step, so
// every state keeps the best of four paths. The candidate order (dropped bit of
// the second step first, then that of the first) makes the lowest-index minimum
// the path that two radix-2 steps would keep when they break ties towards a
// dropped bit of 0.
module kr_tr_viterbi_stage
  import kr_pkg::*;
#(
    parameter int unsigned STAGE = 0
) (
    input  logic                                                     clk,
    // verilator lint_off UNUSEDSIGNAL
    // The stage keeps no control state, only its bound checker reads the reset
    input  logic                                                     rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [     VITERBI_HYPOTHESES-1:0][ VITERBI_IDEAL_W-1:0] ideal,
    input  logic [VITERBI_STEPS_PER_STAGE-1:0][            EQ_W-1:0] sample,
    input  logic [         VITERBI_STATES-1:0][VITERBI_METRIC_W-1:0] metric,
    input  logic [         VITERBI_STATES-1:0][    VITERBI_KEPT-1:0] survivor,
    output logic [         VITERBI_STATES-1:0][VITERBI_METRIC_W-1:0] metric_q,
    output logic [         VITERBI_STATES-1:0][    VITERBI_KEPT-1:0] survivor_q
);

  localparam int unsigned CANDIDATES = 4;
  localparam int unsigned DIFFERENCE_W = VITERBI_DISTANCE_W + 1;

  // Bits leave the state 4 steps after they enter it. The stage decides
  // window bits 2 STAGE - 4 and 2 STAGE - 3 and keeps them if they fall in
  // the word (window bits 8 to 15) or its history (4 to 7).
  localparam int KEEP_INDEX = int'(VITERBI_STEPS_PER_STAGE * STAGE) - int'(LANES);
  localparam bit KEEPS = KEEP_INDEX >= 0 && KEEP_INDEX < int'(VITERBI_KEPT);
  localparam int unsigned KEEP_AT = KEEPS ? unsigned'(KEEP_INDEX) : 0;

  logic [VITERBI_STEPS_PER_STAGE-1:0][VITERBI_HYPOTHESES-1:0][VITERBI_BRANCH_W-1:0] branch_q;
  logic [VITERBI_STATES-1:0][VITERBI_METRIC_W-1:0] metric_d;
  logic [VITERBI_STATES-1:0][VITERBI_KEPT-1:0] survivor_d;

  // Branch metrics
  always_ff @(posedge clk) begin
    for (int unsigned step = 0; step < VITERBI_STEPS_PER_STAGE; step++) begin
      for (int unsigned h = 0; h < VITERBI_HYPOTHESES; h++) begin
        branch_q[step][h] <= branch_of(sample[step], ideal[h]);
      end
    end
  end

  function automatic logic [VITERBI_BRANCH_W-1:0] branch_of(
      input logic [EQ_W-1:0] value, input logic [VITERBI_IDEAL_W-1:0] level);
    logic signed [DIFFERENCE_W-1:0] difference;
    logic [VITERBI_DISTANCE_W-1:0] distance;
    difference = DIFFERENCE_W'(signed'(value)) - DIFFERENCE_W'(signed'(level));
    distance   = VITERBI_DISTANCE_W'(difference < 0 ? -difference : difference);
    return VITERBI_BRANCH_W'(distance) * VITERBI_BRANCH_W'(distance);
  endfunction

  // Add, compare, select
  always_comb begin
    for (int unsigned t = 0; t < VITERBI_STATES; t++) begin
      logic [VITERBI_HISTORY-1:0] state;
      logic [CANDIDATES-1:0][VITERBI_METRIC_W-1:0] candidate;
      logic [CANDIDATES-1:0][VITERBI_HISTORY-1:0] origin;
      logic [CANDIDATES-1:0] wins;
      state = VITERBI_HISTORY'(t);

      for (int unsigned i = 0; i < CANDIDATES; i++) begin
        logic first_dropped;
        logic second_dropped;
        logic [VITERBI_HISTORY:0] first_branch;
        logic [VITERBI_HISTORY:0] second_branch;
        first_dropped = i[0];
        second_dropped = i[1];
        origin[i] = {first_dropped, second_dropped, state[VITERBI_HISTORY-1:2]};
        first_branch = {first_dropped, second_dropped, state[VITERBI_HISTORY-1:1]};
        second_branch = {second_dropped, state};
        candidate[i] = metric[origin[i]] + VITERBI_METRIC_W'(branch_q[0][first_branch])
            + VITERBI_METRIC_W'(branch_q[1][second_branch]);
      end

      for (int unsigned i = 0; i < CANDIDATES; i++) begin
        wins[i] = 1'b1;
        for (int unsigned j = 0; j < CANDIDATES; j++) begin
          if (j < i && candidate[j] <= candidate[i]) wins[i] = 1'b0;
          if (j > i && candidate[j] < candidate[i]) wins[i] = 1'b0;
        end
      end

      metric_d[t]   = '0;
      survivor_d[t] = '0;
      for (int unsigned i = 0; i < CANDIDATES; i++) begin
        if (wins[i]) begin
          metric_d[t]   = metric_d[t] | candidate[i];
          survivor_d[t] = survivor_d[t] | survivor[origin[i]];
          if (KEEPS) begin
            survivor_d[t][KEEP_AT]   = i[0];
            survivor_d[t][KEEP_AT+1] = i[1];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    metric_q   <= metric_d;
    survivor_q <= survivor_d;
  end

endmodule
