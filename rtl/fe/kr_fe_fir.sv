// 8-way FIR equalizer with a working copy of the taps.
// Tap 0 multiplies the newest sample. Each lane sums FIR_TAPS products over a
// window of the current and the two previous words, in four register stages
// whose depth does not depend on FIR_TAPS.
module kr_fe_fir
  import kr_pkg::*;
#(
    parameter int unsigned FIR_TAPS = 12
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    // verilator lint_off UNUSEDSIGNAL
    // taps at or above FIR_TAPS are ignored
    input logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] profile_tap,
    input logic adapt_fe_tap_valid,
    input logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] adapt_fe_tap,
    // verilator lint_on UNUSEDSIGNAL

    input  logic [LANES-1:0][ADC_W+1:0] agc_fir_sample_s3,
    output logic [LANES-1:0][ EQ_W-1:0] fir_out_sample_s7
);

  localparam int unsigned IN_W = ADC_W + 2;
  localparam int unsigned PRODUCT_W = IN_W + FIR_COEF_W;
  localparam int unsigned TAP_SPLIT = FIR_COEF_W / 2;
  localparam int unsigned PIECE_W = IN_W + TAP_SPLIT;
  localparam int unsigned PAIR_W = PRODUCT_W + 1;
  localparam int unsigned PART_W = PAIR_W + 2;
  localparam int unsigned SUM_W = PART_W + 1;
  localparam int unsigned PAIRS = FIR_TAPS_MAX / 2;
  localparam int unsigned WINDOW = 3 * LANES;

  logic signed [FIR_TAPS-1:0][FIR_COEF_W-1:0] tap_q;
  logic signed [LANES-1:0][IN_W-1:0] history1_q;
  logic signed [LANES-1:0][IN_W-1:0] history2_q;
  logic signed [LANES-1:0][FIR_TAPS-1:0][PIECE_W-1:0] upper_s4_q;
  logic signed [LANES-1:0][FIR_TAPS-1:0][PIECE_W-1:0] lower_s4_q;
  logic signed [LANES-1:0][PAIRS-1:0][PAIR_W-1:0] pair_s5_q;
  logic signed [LANES-1:0][1:0][PART_W-1:0] part_s6_q;
  logic signed [LANES-1:0][EQ_W-1:0] sample_s7_q;

  logic signed [WINDOW-1:0][IN_W-1:0] window;
  logic signed [LANES-1:0][PAIRS-1:0][PAIR_W-1:0] pair;
  logic signed [LANES-1:0][1:0][PART_W-1:0] part;

  // Working taps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_q <= FIR_NOMINAL_TAPS[FIR_TAPS-FIR_TAPS_MIN][FIR_TAPS-1:0];
    end else if (start) begin
      tap_q <= profile_tap[FIR_TAPS-1:0];
    end else if (adapt_fe_tap_valid) begin
      tap_q <= adapt_fe_tap[FIR_TAPS-1:0];
    end
  end

  // Sample window, oldest word first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history1_q <= '0;
      history2_q <= '0;
    end else begin
      history1_q <= agc_fir_sample_s3;
      history2_q <= history1_q;
    end
  end

  assign window = {agc_fir_sample_s3, history1_q, history2_q};

  // Products, by the upper (signed) and lower (unsigned) half of each tap. A
  // tap reaches eight lanes, so a whole 10 by 9 product behind its fan-out
  // does not fit one cycle. The first adder level joins the halves, and both
  // fit PIECE_W bits because the lower half is at most 31.
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int tap = 0; tap < FIR_TAPS; tap++) begin
        logic signed [PIECE_W-1:0] sample;
        sample = PIECE_W'($signed(window[2*LANES+lane-tap]));
        upper_s4_q[lane][tap] <= sample * PIECE_W'($signed(tap_q[tap][FIR_COEF_W-1:TAP_SPLIT]));
        lower_s4_q[lane][tap] <= sample * PIECE_W'({1'b0, tap_q[tap][TAP_SPLIT-1:0]});
      end
    end
  end

  // First adder level
  always_comb begin
    pair = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int tap = 0; tap < FIR_TAPS; tap++) begin
        pair[lane][tap/2] = pair[lane][tap/2] +
            (PAIR_W'($signed(upper_s4_q[lane][tap])) <<< TAP_SPLIT) +
            PAIR_W'($signed(lower_s4_q[lane][tap]));
      end
    end
  end

  always_ff @(posedge clk) begin
    pair_s5_q <= pair;
  end

  // Two adder levels
  always_comb begin
    part = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int index = 0; index < PAIRS; index++) begin
        part[lane][index/(PAIRS/2)] = part[lane][index/(PAIRS/2)] +
            PART_W'($signed(pair_s5_q[lane][index]));
      end
    end
  end

  always_ff @(posedge clk) begin
    part_s6_q <= part;
  end

  // Final sum, round and saturate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_s7_q <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        sample_s7_q[lane] <= round_saturate(
            SUM_W'($signed(part_s6_q[lane][0])) + SUM_W'($signed(part_s6_q[lane][1])));
      end
    end
  end

  assign fir_out_sample_s7 = sample_s7_q;

  function automatic logic signed [EQ_W-1:0] round_saturate(input logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-1:0] rounded;
    rounded = (sum + SUM_W'(128)) >>> 8;
    if (rounded > SUM_W'(127)) return EQ_W'(127);
    if (rounded < -SUM_W'(128)) return EQ_W'(-128);
    return rounded[EQ_W-1:0];
  endfunction

endmodule
