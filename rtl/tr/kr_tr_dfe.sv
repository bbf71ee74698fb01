// Tentative 8-way decisions by a loop-unrolled decision-feedback slicer
//
// For every lane we compare the sample with the feedback of all 16 histories
// of the four previous bits in one stage, then a chain of 16:1 selects picks
// each lane's comparison with the bits just decided. The ideal sample of the
// decided bits and the error against it follow, and they feed both the
// Mueller-Muller detector and the adaptation outputs.
module kr_tr_dfe
  import kr_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        target_load,
    input  logic        [TARGET_TAPS-1:0][TARGET_W-1:0] target,
    input  logic                                        in_valid,
    input  logic                                        in_flag,
    input  logic        [      LANES-1:0][    EQ_W-1:0] in_sample,
    output logic                                        out_valid,
    output logic                                        out_flag,
    output logic        [      LANES-1:0]               out_decision,
    output logic        [      LANES-1:0][    EQ_W-1:0] out_error,
    output logic signed [      LANES-1:0][    EQ_W-1:0] ideal_sample,
    output logic signed [      LANES-1:0][    EQ_W-1:0] delayed_sample
);

  localparam int unsigned HISTORY = TARGET_TAPS - 1;
  localparam int unsigned HYPOTHESES = 1 << HISTORY;
  localparam int unsigned OFFSET_W = TARGET_W + 3;
  localparam int unsigned IDEAL_W = TARGET_W + 3;
  localparam int unsigned ERROR_W = IDEAL_W + 1;

  logic signed [TARGET_W-1:0] main_tap_q;
  logic signed [HYPOTHESES-1:0][OFFSET_W-1:0] offset_q;
  logic [LANES-1:0][HYPOTHESES-1:0] compare_q;
  logic [LANES-1:0] decision_d;
  logic [LANES-1:0] decision_q;
  logic [HISTORY-1:0] history_d;
  logic [HISTORY-1:0] history_q;
  logic [LANES-1:0][HISTORY-1:0] lane_history_d;
  logic [LANES-1:0][HISTORY-1:0] lane_history_q;
  logic signed [LANES-1:0][EQ_W-1:0] sample_s1_q;
  logic signed [LANES-1:0][EQ_W-1:0] sample_s2_q;
  logic signed [LANES-1:0][IDEAL_W-1:0] ideal_d;
  logic signed [LANES-1:0][IDEAL_W-1:0] ideal_q;
  logic signed [LANES-1:0][EQ_W-1:0] sample_s3_q;
  logic [LANES-1:0] decision_s3_q;
  logic [3:0] valid_q;
  logic [3:0] flag_q;

  // Feedback of every history, bit m-1 of h being the bit m places back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_tap_q <= '0;
      offset_q   <= '0;
    end else if (target_load) begin
      main_tap_q <= signed'(target[0]);
      for (int unsigned h = 0; h < HYPOTHESES; h++) begin
        offset_q[h] <= feedback_of(HISTORY'(h));
      end
    end
  end

  function automatic logic signed [OFFSET_W-1:0] feedback_of(input logic [HISTORY-1:0] bits);
    logic signed [OFFSET_W-1:0] sum;
    sum = '0;
    for (int unsigned m = 1; m <= HISTORY; m++) begin
      if (bits[m-1]) sum = sum + OFFSET_W'(signed'(target[m]));
      else sum = sum - OFFSET_W'(signed'(target[m]));
    end
    return sum;
  endfunction

  // Comparisons against every history
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int unsigned i = 0; i < LANES; i++) begin
        for (int unsigned h = 0; h < HYPOTHESES; h++) begin
          compare_q[i][h] <= OFFSET_W'(signed'(in_sample[i])) >= signed'(offset_q[h]);
        end
      end
      sample_s1_q <= in_sample;
    end
  end

  // Decision chain, a negative main tap flips the slicer
  always_comb begin
    logic [HISTORY-1:0] bits;
    bits = history_q;
    for (int unsigned i = 0; i < LANES; i++) begin
      lane_history_d[i] = bits;
      decision_d[i] = compare_q[i][bits] ^ main_tap_q[TARGET_W-1];
      bits = {bits[HISTORY-2:0], decision_d[i]};
    end
    history_d = bits;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (valid_q[0]) begin
      history_q <= history_d;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      decision_q <= decision_d;
      lane_history_q <= lane_history_d;
      sample_s2_q <= sample_s1_q;
    end
  end

  // Ideal samples of the decided bits
  always_comb begin
    for (int unsigned i = 0; i < LANES; i++) begin
      ideal_d[i] = IDEAL_W'(offset_q[lane_history_q[i]]) +
          (decision_q[i] ? IDEAL_W'(main_tap_q) : -IDEAL_W'(main_tap_q));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      ideal_q <= ideal_d;
      sample_s3_q <= sample_s2_q;
      decision_s3_q <= decision_q;
    end
  end

  // Error against the ideal samples, saturated
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int unsigned i = 0; i < LANES; i++) begin
        out_error[i] <= saturate(ERROR_W'(signed'(sample_s3_q[i])) - ERROR_W'(signed'(ideal_q[i])));
        ideal_sample[i] <= saturate(ERROR_W'(signed'(ideal_q[i])));
        delayed_sample[i] <= sample_s3_q[i];
      end
      out_decision <= decision_s3_q;
    end
  end

  function automatic logic [EQ_W-1:0] saturate(input logic signed [ERROR_W-1:0] value);
    localparam logic signed [ERROR_W-1:0] HIGH = (1 <<< (EQ_W - 1)) - 1;
    localparam logic signed [ERROR_W-1:0] LOW = -(1 <<< (EQ_W - 1));
    if (value > HIGH) return HIGH[EQ_W-1:0];
    if (value < LOW) return LOW[EQ_W-1:0];
    return value[EQ_W-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      flag_q  <= '0;
    end else begin
      valid_q <= {valid_q[2:0], in_valid};
      flag_q  <= {flag_q[2:0], in_flag & in_valid};
    end
  end

  assign out_valid = valid_q[3];
  assign out_flag  = flag_q[3];

endmodule
