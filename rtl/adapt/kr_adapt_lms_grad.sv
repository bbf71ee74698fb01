// Front half of the LMS. We line up each equalized word with its FIR input
// and with the decisions that timing recovery made for it, compute the slicer
// error against the error target, and form the word's gradient terms for every
// tap and target tap. The error target moves only at window ends and one window
// behind the updates, so the result never depends on the spacing of the words.
module kr_adapt_lms_grad
  import kr_pkg::*;
#(
    parameter int unsigned FIR_TAPS = 12,
    parameter int unsigned DECISION_LATENCY = 5,
    localparam int unsigned A_W = ADC_W + 2,
    localparam int unsigned GRAD_W = 20,
    localparam int unsigned TARGET_GRAD_W = 12,
    localparam int unsigned DECIMATION_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic                                  start,
    input logic                                  sign_error,
    input logic [DECIMATION_W-1:0]               decimation,
    input logic [ TARGET_TAPS-1:0][TARGET_W-1:0] target_now,
    input logic [ TARGET_TAPS-1:0][TARGET_W-1:0] target_start,

    input logic [LANES-1:0][ A_W-1:0] fe_adapt_sample,
    input logic                       fe_eq_valid,
    input logic                       fe_eq_first,
    input logic [LANES-1:0][EQ_W-1:0] fe_eq_sample,
    input logic                       fe_ta_flag,
    input logic                       tr_adapt_valid,
    input logic [LANES-1:0]           tr_adapt_decision,

    output logic                                       grad_valid,
    output logic                                       grad_first,
    output logic                                       grad_last,
    output logic [FIR_TAPS_MAX-1:0][       GRAD_W-1:0] grad_tap,
    output logic [ TARGET_TAPS-1:1][TARGET_GRAD_W-1:0] grad_target
);

  localparam int unsigned L = DECISION_LATENCY;
  localparam int unsigned FIR_INPUT_LEAD = 9;
  localparam int unsigned A_DEPTH = L + FIR_INPUT_LEAD + 5;
  localparam int unsigned A_AT_PRODUCT = L + FIR_INPUT_LEAD + 2;
  localparam int unsigned COUNT_W = 10;
  localparam int unsigned DECISION_DEPTH = 4;
  localparam int unsigned HISTORY = TARGET_TAPS - 1;
  localparam int unsigned PARTIAL_W = TARGET_W + 2;
  localparam int unsigned A_WINDOW = 3 * LANES;
  localparam int unsigned HALF_W = EQ_W / 2;
  localparam int unsigned HALF_PRODUCT_W = A_W + HALF_W + 1;

  // Stream alignment
  logic [               L:0]                      eq_valid_q;
  logic [               L:0]                      eq_first_q;
  logic [               L:0]                      eq_flag_q;
  logic [               L:0][LANES-1:0][EQ_W-1:0] eq_sample_q;
  logic [       A_DEPTH-1:0][LANES-1:0][ A_W-1:0] a_q;
  logic                                           tr_valid_q;
  logic [DECISION_DEPTH-1:0][LANES-1:0]           decision_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_valid_q <= '0;
      eq_first_q <= '0;
      eq_flag_q  <= '0;
      tr_valid_q <= 1'b0;
    end else begin
      eq_valid_q <= {eq_valid_q[L-1:0], fe_eq_valid};
      eq_first_q <= {eq_first_q[L-1:0], fe_eq_valid && fe_eq_first};
      eq_flag_q  <= {eq_flag_q[L-1:0], fe_ta_flag};
      tr_valid_q <= tr_adapt_valid;
    end
  end

  always_ff @(posedge clk) begin
    eq_sample_q <= {eq_sample_q[L-1:0], fe_eq_sample};
    a_q <= {a_q[A_DEPTH-2:0], fe_adapt_sample};
    decision_q <= {decision_q[DECISION_DEPTH-2:0], tr_adapt_decision};
  end

  // Run membership and windows. A run begins with the first word of the
  // record that the start began.
  logic               run_q;
  logic               run_first;
  logic               used;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] window_mask;
  logic               window_first;
  logic               window_last;

  assign run_first = eq_first_q[L];
  assign used = tr_valid_q && eq_valid_q[L] && !eq_flag_q[L] && (run_q || run_first);
  assign window_mask = COUNT_W'((1 << (decimation + 3)) - 1);
  assign window_first = used && ((count_q & window_mask) == '0);
  assign window_last = used && ((count_q & window_mask) == window_mask);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q   <= 1'b0;
      count_q <= '0;
    end else if (start) begin
      run_q   <= 1'b0;
      count_q <= '0;
    end else begin
      if (run_first) begin
        run_q <= 1'b1;
      end
      if (used) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  // Error target, switched after the last word of each window
  logic [TARGET_TAPS-1:0][TARGET_W-1:0] error_target_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_target_q <= '0;
    end else if (start) begin
      error_target_q <= target_start;
    end else if (window_last) begin
      error_target_q <= target_now;
    end
  end

  // Flags along the pipeline
  logic [4:1] used_q;
  logic [4:1] first_q;
  logic [4:1] last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q  <= '0;
      first_q <= '0;
      last_q  <= '0;
    end else if (start) begin
      used_q  <= '0;
      first_q <= '0;
      last_q  <= '0;
    end else begin
      used_q  <= {used_q[3:1], used};
      first_q <= {first_q[3:1], window_first};
      last_q  <= {last_q[3:1], window_last};
    end
  end

  // Partial ideal sums
  logic [LANES+HISTORY-1:0]                bits_now;
  logic [        LANES-1:0][PARTIAL_W-1:0] partial_near;
  logic [        LANES-1:0][PARTIAL_W-1:0] partial_far;
  logic [        LANES-1:0][PARTIAL_W-1:0] partial_near_q;
  logic [        LANES-1:0][PARTIAL_W-1:0] partial_far_q;
  logic [        LANES-1:0][     EQ_W-1:0] sample_s1_q;

  assign bits_now = {decision_q[0], decision_q[1][LANES-1:LANES-HISTORY]};

  function automatic logic signed [PARTIAL_W-1:0] ideal_term(input logic bit_value,
                                                             input logic [TARGET_W-1:0] tap);
    logic signed [PARTIAL_W-1:0] value;
    value = PARTIAL_W'(signed'(tap));
    return bit_value ? value : -value;
  endfunction

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      partial_near[lane] = ideal_term(bits_now[lane+HISTORY], error_target_q[0]) +
          ideal_term(bits_now[lane+HISTORY-1], error_target_q[1]) +
          ideal_term(bits_now[lane+HISTORY-2], error_target_q[2]);
      partial_far[lane] = ideal_term(bits_now[lane+HISTORY-3], error_target_q[3]) +
          ideal_term(bits_now[lane+HISTORY-4], error_target_q[4]);
    end
  end

  always_ff @(posedge clk) begin
    partial_near_q <= partial_near;
    partial_far_q <= partial_far;
    sample_s1_q <= eq_sample_q[L];
  end

  // Slicer error and the step factor, the error itself or its sign
  logic [LANES-1:0][           EQ_W-1:0] error;
  logic [LANES-1:0][VITERBI_IDEAL_W-1:0] ideal;
  logic [LANES-1:0][           EQ_W-1:0] factor_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      ideal[lane] = VITERBI_IDEAL_W'(signed'(partial_near_q[lane])) +
          VITERBI_IDEAL_W'(signed'(partial_far_q[lane]));
      error[lane] = slicer_error(sample_s1_q[lane], ideal[lane]);
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!sign_error) begin
        factor_q[lane] <= error[lane];
      end else if (error[lane][EQ_W-1]) begin
        factor_q[lane] <= '1;
      end else if (error[lane] != '0) begin
        factor_q[lane] <= EQ_W'(1);
      end else begin
        factor_q[lane] <= '0;
      end
    end
  end

  // Tap products, in two halves of the factor. Each half is a 4 by 9 bit
  // product, and the next stage adds the high half shifted by four, because a
  // whole 8 by 9 product with its fanout misses the channel clock.
  logic [A_WINDOW-1:0][A_W-1:0] a_window;
  logic [FIR_TAPS_MAX-1:0][LANES-1:0][HALF_PRODUCT_W-1:0] product_low_q;
  logic [FIR_TAPS_MAX-1:0][LANES-1:0][HALF_PRODUCT_W-1:0] product_high_q;

  assign a_window = {a_q[A_AT_PRODUCT], a_q[A_AT_PRODUCT+1], a_q[A_AT_PRODUCT+2]};

  always_ff @(posedge clk) begin
    for (int tap = 0; tap < FIR_TAPS_MAX; tap++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (tap < FIR_TAPS) begin
          product_low_q[tap][lane] <=
              HALF_PRODUCT_W'(signed'(a_window[2*LANES+lane-tap])) *
              HALF_PRODUCT_W'({1'b0, factor_q[lane][HALF_W-1:0]});
          product_high_q[tap][lane] <=
              HALF_PRODUCT_W'(signed'(a_window[2*LANES+lane-tap])) *
              HALF_PRODUCT_W'(signed'(factor_q[lane][EQ_W-1:HALF_W]));
        end else begin
          product_low_q[tap][lane]  <= '0;
          product_high_q[tap][lane] <= '0;
        end
      end
    end
  end

  // Target terms
  logic [LANES+HISTORY-1:0]                    bits_product;
  logic [  TARGET_TAPS-1:1][TARGET_GRAD_W-1:0] target_term;
  logic [  TARGET_TAPS-1:1][TARGET_GRAD_W-1:0] target_term_q;
  logic [  TARGET_TAPS-1:1][TARGET_GRAD_W-1:0] grad_target_q;

  assign bits_product = {decision_q[2], decision_q[3][LANES-1:LANES-HISTORY]};

  always_comb begin
    for (int tap = 1; tap < TARGET_TAPS; tap++) begin
      target_term[tap] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (bits_product[lane+HISTORY-tap]) begin
          target_term[tap] = target_term[tap] + TARGET_GRAD_W'(signed'(factor_q[lane]));
        end else begin
          target_term[tap] = target_term[tap] - TARGET_GRAD_W'(signed'(factor_q[lane]));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    target_term_q <= target_term;
    grad_target_q <= target_term_q;
  end

  // Word gradient per tap
  logic [FIR_TAPS_MAX-1:0][GRAD_W-1:0] word_sum;
  logic [FIR_TAPS_MAX-1:0][GRAD_W-1:0] grad_tap_q;

  always_comb begin
    for (int tap = 0; tap < FIR_TAPS_MAX; tap++) begin
      word_sum[tap] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        word_sum[tap] = word_sum[tap] + GRAD_W'(signed'(product_low_q[tap][lane])) +
            (GRAD_W'(signed'(product_high_q[tap][lane])) << HALF_W);
      end
    end
  end

  always_ff @(posedge clk) begin
    grad_tap_q <= word_sum;
  end

  assign grad_valid = used_q[4];
  assign grad_first = first_q[4];
  assign grad_last = last_q[4];
  assign grad_tap = grad_tap_q;
  assign grad_target = grad_target_q;

endmodule
