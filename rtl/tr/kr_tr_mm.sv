// Ideal samples, decision errors and the 8-way Mueller-Muller timing error
//
// We take each word's Viterbi decisions with the four bits before it, look up
// every lane's ideal sample in a table of the 32 bit patterns of the target,
// and form the decision errors and both cross products of every lane in one
// stage. The products of every sample with every target tap are formed a
// cycle ahead, so a cross product is a signed sum of five of them chosen by
// the bits. The second stage sums the cross products into the timing error
// of the word.
module kr_tr_mm
  import kr_pkg::*;
#(
    parameter int unsigned PD_W = 10,
    parameter int unsigned MM_SHIFT = 6
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        target_load,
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
  localparam int unsigned ERROR_W = IDEAL_W + 1;
  localparam int unsigned TAP_PRODUCT_W = EQ_W + TARGET_W;
  localparam int unsigned TERM_W = EQ_W + IDEAL_W + 1;
  localparam int unsigned SUM_W = TERM_W + $clog2(LANES);
  localparam int unsigned BITS = HISTORY + LANES;

  logic signed [PATTERNS-1:0][IDEAL_W-1:0] table_q;
  logic [BITS-1:0] bits;
  logic signed [LANES-1:0][IDEAL_W-1:0] ideal;
  logic [TARGET_TAPS-1:0][TARGET_W-1:0] tap_q;
  logic [LANES-1:0][TARGET_TAPS-1:0][TAP_PRODUCT_W-1:0] product_q;
  logic [TARGET_TAPS-1:0][TAP_PRODUCT_W-1:0] last_product_q;
  logic [TARGET_TAPS-1:0] last_pattern_q;
  logic [LANES-1:0][TARGET_TAPS-1:0] pattern;
  logic signed [LANES-1:0][TERM_W-1:0] lead_q;
  logic signed [LANES-1:0][TERM_W-1:0] lag_q;
  logic signed [SUM_W-1:0] sum_d;
  logic signed [SUM_W-1:0] scaled_d;
  logic [1:0] valid_q;
  logic [1:0] flag_q;

  // Ideal sample of every pattern, bit m of the index being the bit m places back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
      tap_q   <= '0;
    end else if (target_load) begin
      tap_q <= target;
      for (int unsigned h = 0; h < PATTERNS; h++) begin
        table_q[h] <= ideal_of(TARGET_TAPS'(h));
      end
    end
  end

  function automatic logic signed [IDEAL_W-1:0] ideal_of(input logic [TARGET_TAPS-1:0] bits_of);
    logic signed [IDEAL_W-1:0] sum;
    sum = '0;
    for (int unsigned m = 0; m < TARGET_TAPS; m++) begin
      if (bits_of[m]) sum = sum + IDEAL_W'(signed'(target[m]));
      else sum = sum - IDEAL_W'(signed'(target[m]));
    end
    return sum;
  endfunction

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

  // y[a] yhat[b] as the sum over the taps of +-t_j y[a], signed by the bits of b
  function automatic logic signed [TERM_W-1:0] cross_of(
      input logic [TARGET_TAPS-1:0][TAP_PRODUCT_W-1:0] products,
      input logic [TARGET_TAPS-1:0] signs);
    logic signed [TERM_W-1:0] sum;
    sum = '0;
    for (int unsigned j = 0; j < TARGET_TAPS; j++) begin
      if (signs[j]) sum = sum + TERM_W'(signed'(products[j]));
      else sum = sum - TERM_W'(signed'(products[j]));
    end
    return sum;
  endfunction

  // Decision errors and cross products. Lane 0 pairs with lane 7 of the
  // previous word.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      last_product_q <= product_q[LANES-1];
      last_pattern_q <= pattern[LANES-1];
      word_decision  <= in_decision;
      for (int unsigned i = 0; i < LANES; i++) begin
        word_error[i] <= saturate(ERROR_W'(signed'(in_sample[i])) - ERROR_W'(signed'(ideal[i])));
        if (i == 0) begin
          lead_q[i] <= cross_of(last_product_q, pattern[0]);
          lag_q[i]  <= cross_of(product_q[0], last_pattern_q);
        end else begin
          lead_q[i] <= cross_of(product_q[i-1], pattern[i]);
          lag_q[i]  <= cross_of(product_q[i], pattern[i-1]);
        end
      end
    end
  end

  function automatic logic [EQ_W-1:0] saturate(input logic signed [ERROR_W-1:0] value);
    localparam logic signed [ERROR_W-1:0] HIGH = (1 <<< (EQ_W - 1)) - 1;
    localparam logic signed [ERROR_W-1:0] LOW = -(1 <<< (EQ_W - 1));
    if (value > HIGH) return HIGH[EQ_W-1:0];
    if (value < LOW) return LOW[EQ_W-1:0];
    return value[EQ_W-1:0];
  endfunction

  // Sum, scale to quarter codes and saturate
  always_comb begin
    sum_d = '0;
    for (int unsigned i = 0; i < LANES; i++) begin
      sum_d = sum_d + SUM_W'(signed'(lead_q[i])) - SUM_W'(signed'(lag_q[i]));
    end
    scaled_d = sum_d >>> MM_SHIFT;
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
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
      valid_q <= {valid_q[0], in_valid};
      flag_q  <= {flag_q[0], in_flag & in_valid};
    end
  end

  assign word_valid = valid_q[0];
  assign word_flag  = flag_q[0];
  assign pd_valid   = valid_q[1];
  assign pd_flag    = flag_q[1];

endmodule
