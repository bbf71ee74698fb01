// Ideal samples, decision errors and the 8-way Mueller-Muller timing error
//
// We take each word's Viterbi decisions with the four bits before it, look up
// every lane's ideal sample in a table of the 32 bit patterns of the target,
// and form the decision errors and both cross products of every lane in one
// stage. The products of every sample with every target tap are formed a
// cycle ahead, so a cross product is a signed sum of five of them chosen by
// the bits. A tree of carry-save rows takes the 80 signed products of a word
// to 16 rows in the first stage and to two in the second, and the third adds
// the two into the timing error.
module kr_tr_mm
  import kr_pkg::*;
#(
    parameter int unsigned PD_W = 10,
    parameter int unsigned MM_SHIFT = 6
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        tap_load,
    input  logic                                        table_load,
    input  logic        [TARGET_TAPS-1:0][TARGET_W-1:0] target,
    input  logic                                        in_valid,
    input  logic                                        in_flag,
    input  logic        [      LANES-1:0][    EQ_W-1:0] early_sample,
    input  logic        [      LANES-1:0][    EQ_W-1:0] in_sample,
    input  logic        [      LANES-1:0]               in_decision,
    input  logic        [TARGET_TAPS-2:0]               in_history,
    output logic                                        word_valid,
    output logic                                        word_flag,
    output logic        [      LANES-1:0]               word_decision,
    output logic        [      LANES-1:0][    EQ_W-1:0] word_error,
    output logic                                        pd_valid,
    output logic                                        pd_flag,
    output logic signed [       PD_W-1:0]               pd_error
);

  localparam int unsigned HISTORY = TARGET_TAPS - 1;
  localparam int unsigned PATTERNS = 1 << TARGET_TAPS;
  localparam int unsigned IDEAL_W = VITERBI_IDEAL_W;
  localparam int unsigned TAP_PRODUCT_W = EQ_W + TARGET_W;
  localparam int unsigned TERM_W = EQ_W + IDEAL_W + 1;
  localparam int unsigned SUM_W = TERM_W + $clog2(LANES);
  localparam int unsigned BITS = HISTORY + LANES;
  localparam int unsigned ROWS = 2 * TARGET_TAPS * LANES + 1;
  localparam int unsigned FIRST_LEVELS = 4;
  localparam int unsigned MIDDLE_ROWS = rows_after(ROWS, FIRST_LEVELS);

  logic signed [PATTERNS-1:0][IDEAL_W-1:0] table_q;
  logic [BITS-1:0] bits;
  logic signed [LANES-1:0][IDEAL_W-1:0] ideal;
  logic [TARGET_TAPS-1:0][TARGET_W-1:0] tap_q;
  logic [LANES-1:0][TARGET_TAPS-1:0][TAP_PRODUCT_W-1:0] product_q;
  logic [TARGET_TAPS-1:0][TAP_PRODUCT_W-1:0] last_product_q;
  logic [TARGET_TAPS-1:0] last_pattern_q;
  logic [LANES-1:0][TARGET_TAPS-1:0] pattern;
  logic [ROWS-1:0][SUM_W-1:0] rows;
  logic [MIDDLE_ROWS-1:0][SUM_W-1:0] middle_rows;
  logic [MIDDLE_ROWS-1:0][SUM_W-1:0] middle_rows_q;
  logic [1:0][SUM_W-1:0] word_rows;
  logic [1:0][SUM_W-1:0] word_rows_q;
  logic signed [SUM_W-1:0] sum_d;
  logic signed [SUM_W-1:0] scaled_d;
  logic [2:0] valid_q;
  logic [2:0] flag_q;

  // Target of the words. A record's taps are loaded two cycles before its
  // first word comes in, in time for that word's tap products, and the table
  // of the ideal sample of every pattern (bit m of the index being the bit m
  // places back) is built from them a cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_q <= '0;
    end else if (tap_load) begin
      tap_q <= target;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
    end else if (table_load) begin
      for (int unsigned h = 0; h < PATTERNS; h++) begin
        table_q[h] <= target_ideal(tap_q, TARGET_TAPS'(h));
      end
    end
  end

  // Ideal samples of the word, oldest history bit first in the bit string
  always_comb begin
    for (int unsigned m = 0; m < HISTORY; m++) bits[m] = in_history[HISTORY-1-m];
    for (int unsigned i = 0; i < LANES; i++) bits[HISTORY+i] = in_decision[i];
    for (int unsigned i = 0; i < LANES; i++) begin
      for (int unsigned m = 0; m < TARGET_TAPS; m++) pattern[i][m] = bits[HISTORY+i-m];
      ideal[i] = signed'(table_q[pattern[i]]);
    end
  end

  // Tap products of the word that comes next
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < LANES; i++) begin
      for (int unsigned j = 0; j < TARGET_TAPS; j++) begin
        product_q[i][j] <= TAP_PRODUCT_W'(signed'(early_sample[i])) *
            TAP_PRODUCT_W'(signed'(tap_q[j]));
      end
    end
  end

  // Rows of the word's timing error. A cross product is the sum over the taps
  // of +-t_j y, signed by the bits of the other lane, so every row is a tap
  // product or its complement. The +1 of every complement is gathered in the
  // last row: lane i complements the lead products of its 0 bits and the lag
  // products of lane i - 1's 1 bits, and over the word these counts add up to
  // LANES * TARGET_TAPS plus the 1 bits of the previous word's last pattern
  // less those of lane 7.
  always_comb begin
    for (int unsigned i = 0; i < LANES; i++) begin
      for (int unsigned j = 0; j < TARGET_TAPS; j++) begin
        logic [TAP_PRODUCT_W-1:0] lead_product;
        logic lead_sign;
        logic lag_sign;
        lead_product = i == 0 ? last_product_q[j] : product_q[i-1][j];
        lead_sign = pattern[i][j];
        lag_sign = i == 0 ? last_pattern_q[j] : pattern[i-1][j];
        rows[2*TARGET_TAPS*i+j] = lead_sign ? SUM_W'(signed'(lead_product))
            : ~SUM_W'(signed'(lead_product));
        rows[2*TARGET_TAPS*i+TARGET_TAPS+j] = lag_sign ? ~SUM_W'(signed'(product_q[i][j]))
            : SUM_W'(signed'(product_q[i][j]));
      end
    end
    rows[ROWS-1] = SUM_W'(LANES * TARGET_TAPS) + SUM_W'($countones(last_pattern_q)) -
        SUM_W'($countones(pattern[LANES-1]));
  end

  // The tree, FIRST_LEVELS levels in the first stage and the rest in the second
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // Only the rows that a level leaves are read
    logic [ROWS-1:0][SUM_W-1:0] first;
    logic [ROWS-1:0][SUM_W-1:0] last;
    // verilator lint_on UNUSEDSIGNAL
    first       = compress(rows, ROWS, FIRST_LEVELS);
    last        = compress((ROWS * SUM_W)'(middle_rows_q), MIDDLE_ROWS, ROWS);
    middle_rows = first[MIDDLE_ROWS-1:0];
    word_rows   = last[1:0];
  end

  function automatic int unsigned rows_after(input int unsigned count_in,
                                             input int unsigned levels);
    int unsigned count;
    count = count_in;
    for (int unsigned depth = 0; depth < levels; depth++) begin
      if (count > 2) count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  // Three rows into two at every level, modulo 2^SUM_W, for at most the given
  // number of levels or until two rows are left
  function automatic logic [ROWS-1:0][SUM_W-1:0] compress(input logic [ROWS-1:0][SUM_W-1:0] rows_in,
                                                          input int unsigned count_in,
                                                          input int unsigned levels);
    logic [ROWS-1:0][SUM_W-1:0] level;
    logic [ROWS-1:0][SUM_W-1:0] next;
    int unsigned count;
    int unsigned groups;
    level = rows_in;
    count = count_in;
    for (int unsigned depth = 0; depth < ROWS; depth++) begin
      groups = count > 2 && depth < levels ? count / 3 : 0;
      next   = level;
      for (int unsigned g = 0; g < ROWS / 3; g++) begin
        if (g < groups) begin
          next[2*g]   = level[3*g] ^ level[3*g+1] ^ level[3*g+2];
          next[2*g+1] = majority(level[3*g], level[3*g+1], level[3*g+2]) << 1;
        end
      end
      for (int unsigned r = 0; r < 2; r++) begin
        if (groups > 0 && r < count % 3) next[2*groups+r] = level[3*groups+r];
      end
      level = next;
      if (groups > 0) count = 2 * groups + count % 3;
    end
    return level;
  endfunction

  function automatic logic [SUM_W-1:0] majority(
      input logic [SUM_W-1:0] x, input logic [SUM_W-1:0] y, input logic [SUM_W-1:0] z);
    return (x & y) | (x & z) | (y & z);
  endfunction

  // Decision errors and the word's carry-save timing error
  always_ff @(posedge clk) begin
    if (in_valid) begin
      last_product_q <= product_q[LANES-1];
      last_pattern_q <= pattern[LANES-1];
      word_decision  <= in_decision;
      middle_rows_q  <= middle_rows;
      for (int unsigned i = 0; i < LANES; i++) begin
        word_error[i] <= slicer_error(in_sample[i], ideal[i]);
      end
    end
  end


  always_ff @(posedge clk) begin
    if (valid_q[0]) word_rows_q <= word_rows;
  end

  // Sum, scale to quarter codes and saturate
  always_comb begin
    sum_d = word_rows_q[0] + word_rows_q[1];
    scaled_d = sum_d >>> MM_SHIFT;
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      if (scaled_d > SUM_W'((1 <<< (PD_W - 1)) - 1)) pd_error <= PD_W'((1 <<< (PD_W - 1)) - 1);
      else if (scaled_d < -SUM_W'(1 <<< (PD_W - 1))) pd_error <= PD_W'(-(1 <<< (PD_W - 1)));
      else pd_error <= scaled_d[PD_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      flag_q  <= '0;
    end else begin
      valid_q <= {valid_q[1:0], in_valid};
      flag_q  <= {flag_q[1:0], in_flag & in_valid};
    end
  end

  assign word_valid = valid_q[0];
  assign word_flag  = flag_q[0];
  assign pd_valid   = valid_q[2];
  assign pd_flag    = flag_q[2];

endmodule
