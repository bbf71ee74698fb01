// One stage of the windowed Viterbi: two trellis steps of one window
//
// The stage takes the differences between its two samples and the 32 ideal
// samples two cycles ahead of the add-compare-select, and squares and sums them
// into the 64 metrics of two-step branches one cycle ahead. It takes the two
// steps as one radix-4 step, so every state keeps the best of four paths. The
// compares work on the four-term differences of metric and branch, so they do
// not wait for the candidate sums. The candidate order (dropped bit of the
// second step high, that of the first low) makes the lowest-index minimum the
// path that two radix-2 steps keep when they break ties towards a dropped 0.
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
    // verilator lint_off UNUSEDSIGNAL
    // Only stage 0 sees empty cycles on its samples
    input  logic                                                     empty,
    input  logic [     VITERBI_HYPOTHESES-1:0][ VITERBI_IDEAL_W-1:0] empty_ideal,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [         VITERBI_STATES-1:0][VITERBI_METRIC_W-1:0] metric,
    input  logic [         VITERBI_STATES-1:0][    VITERBI_KEPT-1:0] survivor,
    output logic [         VITERBI_STATES-1:0][VITERBI_METRIC_W-1:0] metric_q,
    output logic [         VITERBI_STATES-1:0][    VITERBI_KEPT-1:0] survivor_q
);

  localparam int unsigned CANDIDATES = 4;
  localparam int unsigned PAIRS = VITERBI_STATES * CANDIDATES;
  localparam int unsigned DIFFERENCE_W = VITERBI_DISTANCE_W + 1;
  localparam int unsigned COMPARE_W = VITERBI_METRIC_W + 2;
  localparam int unsigned LOW_W = VITERBI_METRIC_W / 2;
  localparam int unsigned HIGH_W = VITERBI_METRIC_W - LOW_W;

  // Bits leave the state 4 steps after they enter it. The stage decides
  // window bits 2 STAGE - 4 and 2 STAGE - 3 and keeps them if they fall in
  // the word (window bits 8 to 15) or its history (4 to 7).
  localparam int KEEP_INDEX = int'(VITERBI_STEPS_PER_STAGE * STAGE) - int'(LANES);
  localparam bit KEEPS = KEEP_INDEX >= 0 && KEEP_INDEX < int'(VITERBI_KEPT);
  localparam int unsigned KEEP_AT = KEEPS ? unsigned'(KEEP_INDEX) : 0;

  logic [VITERBI_STEPS_PER_STAGE-1:0][VITERBI_HYPOTHESES-1:0][DIFFERENCE_W-1:0] difference_q;
  logic [PAIRS-1:0][VITERBI_PAIR_W-1:0] pair;
  logic [VITERBI_STATES-1:0][VITERBI_METRIC_W-1:0] metric_d;
  logic [VITERBI_STATES-1:0][VITERBI_KEPT-1:0] survivor_d;

  // Two-step branch metrics. Stage 0 takes the differences of an empty
  // cycle, whose samples are zero, from that window's own table. The late
  // valid bit of the input port then only selects at the register, and the
  // subtract starts from the samples at once.
  always_ff @(posedge clk) begin
    for (int unsigned step = 0; step < VITERBI_STEPS_PER_STAGE; step++) begin
      for (int unsigned h = 0; h < VITERBI_HYPOTHESES; h++) begin
        if (STAGE == 0 && empty) begin
          difference_q[step][h] <= -DIFFERENCE_W'(signed'(empty_ideal[h]));
        end else begin
          difference_q[step][h] <= DIFFERENCE_W'(signed'(sample[step]))
              - DIFFERENCE_W'(signed'(ideal[h]));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    pair <= pairs_of(difference_q);
  end

  // Pair p = {first dropped bit, second dropped bit, state} sums the branch
  // into the middle state and the branch from it into the state. The square
  // of a difference is below 2^20, so the low bits of the sign-extended
  // product are exact and no absolute value is needed.
  function automatic logic [PAIRS-1:0][VITERBI_PAIR_W-1:0] pairs_of(
      input logic [VITERBI_STEPS_PER_STAGE-1:0][VITERBI_HYPOTHESES-1:0][DIFFERENCE_W-1:0] value);
    logic [VITERBI_STEPS_PER_STAGE-1:0][VITERBI_HYPOTHESES-1:0][VITERBI_BRANCH_W-1:0] branch;
    logic [PAIRS-1:0][VITERBI_PAIR_W-1:0] sum;
    for (int unsigned step = 0; step < VITERBI_STEPS_PER_STAGE; step++) begin
      for (int unsigned h = 0; h < VITERBI_HYPOTHESES; h++) begin
        logic signed [VITERBI_BRANCH_W-1:0] wide;
        wide = VITERBI_BRANCH_W'(signed'(value[step][h]));
        branch[step][h] = wide * wide;
      end
    end
    for (int unsigned p = 0; p < PAIRS; p++) begin
      logic [VITERBI_HISTORY+1:0] path;
      path = (VITERBI_HISTORY + 2)'(p);
      sum[p] = VITERBI_PAIR_W'(branch[0][path[VITERBI_HISTORY+1:1]])
          + VITERBI_PAIR_W'(branch[1][path[VITERBI_HISTORY:0]]);
    end
    return sum;
  endfunction

  // Sign of (plus_metric + plus_branch) - (minus_metric + minus_branch). Two
  // carry-save rows take the four terms to two words, and the carry into their
  // top bit comes from a tree of generate and propagate terms, because a
  // rippled compare does not fit the add-compare-select cycle.
  function automatic logic negative(input logic [VITERBI_METRIC_W-1:0] plus_metric,
                                    input logic [VITERBI_PAIR_W-1:0] plus_branch,
                                    input logic [VITERBI_METRIC_W-1:0] minus_metric,
                                    input logic [VITERBI_PAIR_W-1:0] minus_branch);
    logic [COMPARE_W-1:0] first;
    logic [COMPARE_W-1:0] second;
    logic [COMPARE_W-1:0] third;
    logic [COMPARE_W-1:0] fourth;
    logic [COMPARE_W-1:0] partial;
    logic [COMPARE_W-1:0] partial_carry;
    logic [COMPARE_W-1:0] sum;
    logic [COMPARE_W-1:0] carry;
    logic [COMPARE_W-2:0] generates;
    logic [COMPARE_W-2:0] propagates;

    // The two subtracted terms are inverted, and their two +1 go in the free
    // low bits of the carry rows
    first = COMPARE_W'(plus_metric);
    second = COMPARE_W'(plus_branch);
    third = ~COMPARE_W'(minus_metric);
    fourth = ~COMPARE_W'(minus_branch);
    partial = first ^ second ^ third;
    partial_carry = (majority(first, second, third) << 1) | COMPARE_W'(1);
    sum = partial ^ partial_carry ^ fourth;
    carry = (majority(partial, partial_carry, fourth) << 1) | COMPARE_W'(1);

    // Block k covers bits k to k + 2 span - 1 after the step of that span
    generates = sum[COMPARE_W-2:0] & carry[COMPARE_W-2:0];
    propagates = sum[COMPARE_W-2:0] | carry[COMPARE_W-2:0];
    for (int unsigned span = 1; span < COMPARE_W - 1; span = span * 2) begin
      for (int unsigned k = 0; k + span < COMPARE_W - 1; k = k + 2 * span) begin
        generates[k]  = generates[k+span] | (propagates[k+span] & generates[k]);
        propagates[k] = propagates[k+span] & propagates[k];
      end
    end
    return sum[COMPARE_W-1] ^ carry[COMPARE_W-1] ^ generates[0];
  endfunction

  // Candidate metric, as a carry select on two half-width adds so that it is
  // ready with the compares
  function automatic logic [VITERBI_METRIC_W-1:0] sum_of(input logic [VITERBI_METRIC_W-1:0] path,
                                                         input logic [VITERBI_PAIR_W-1:0] branch);
    logic [VITERBI_METRIC_W-1:0] wide;
    logic [LOW_W:0] low;
    logic [HIGH_W-1:0] high;
    logic [HIGH_W-1:0] high_carried;
    wide = VITERBI_METRIC_W'(branch);
    low = (LOW_W + 1)'(path[LOW_W-1:0]) + (LOW_W + 1)'(wide[LOW_W-1:0]);
    high = path[VITERBI_METRIC_W-1:LOW_W] + wide[VITERBI_METRIC_W-1:LOW_W];
    high_carried = path[VITERBI_METRIC_W-1:LOW_W] + wide[VITERBI_METRIC_W-1:LOW_W] + 1'b1;
    return {low[LOW_W] ? high_carried : high, low[LOW_W-1:0]};
  endfunction

  function automatic logic [COMPARE_W-1:0] majority(
      input logic [COMPARE_W-1:0] x, input logic [COMPARE_W-1:0] y, input logic [COMPARE_W-1:0] z);
    return (x & y) | (x & z) | (y & z);
  endfunction

  // Add, compare, select
  always_comb begin
    for (int unsigned t = 0; t < VITERBI_STATES; t++) begin
      logic [VITERBI_HISTORY-1:0] state;
      logic [CANDIDATES-1:0][VITERBI_HISTORY-1:0] origin;
      logic [CANDIDATES-1:0][VITERBI_PAIR_W-1:0] branch;
      logic [CANDIDATES-1:0][VITERBI_METRIC_W-1:0] candidate;
      logic [CANDIDATES-1:0][CANDIDATES-1:0] below;
      logic [CANDIDATES-1:0] wins;
      state = VITERBI_HISTORY'(t);

      for (int unsigned i = 0; i < CANDIDATES; i++) begin
        logic first_dropped;
        logic second_dropped;
        first_dropped = i[0];
        second_dropped = i[1];
        origin[i] = {first_dropped, second_dropped, state[VITERBI_HISTORY-1:2]};
        branch[i] = pair[{first_dropped, second_dropped, state}];
        candidate[i] = sum_of(metric[origin[i]], branch[i]);
      end

      // below[a][b]: candidate b is strictly smaller than candidate a, a < b
      below = '0;
      for (int unsigned a = 0; a < CANDIDATES; a++) begin
        for (int unsigned b = a + 1; b < CANDIDATES; b++) begin
          below[a][b] = negative(metric[origin[b]], branch[b], metric[origin[a]], branch[a]);
        end
      end

      for (int unsigned i = 0; i < CANDIDATES; i++) begin
        wins[i] = 1'b1;
        for (int unsigned j = 0; j < CANDIDATES; j++) begin
          if (j < i && !below[j][i]) wins[i] = 1'b0;
          if (j > i && below[i][j]) wins[i] = 1'b0;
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
