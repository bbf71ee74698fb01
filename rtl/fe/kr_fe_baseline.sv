// Baseline restoration: subtract a running DC estimate from every lane.
// The estimate follows the mean of the restored samples with a gain of
// 2^-shift per word, and the word sum also feeds the asperity detector.
// The update for a word lands four edges after it was taken, so the next
// three words still see the old estimate.
module kr_fe_baseline
  import kr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                        start,
    input  logic [      3:0]            shift,
    input  logic [LANES-1:0][ADC_W-1:0] in_sample_s0,
    input  logic                        update_s3,
    output logic [LANES-1:0][  ADC_W:0] base_agc_sample_s1,
    output logic [ADC_W+3:0]            base_ta_sum_s2,
    output logic [ADC_W+3:0]            base_ta_sum_s3
);

  localparam int unsigned BASE_W = ADC_W + 1;
  localparam int unsigned SUM_W = BASE_W + 3;
  localparam int unsigned DC_W = 24;
  localparam int unsigned DC_FRAC = 16;
  localparam int unsigned STEP_W = DC_W + 4;

  logic signed [DC_W-1:0] dc_q;
  logic signed [DC_W-DC_FRAC:0] dc_round;
  logic signed [LANES-1:0][BASE_W-1:0] sample_s1_q;
  logic signed [SUM_W-1:0] sum_s2_q;
  logic signed [SUM_W-1:0] sum_s3_q;
  logic signed [STEP_W-1:0] step_s3_q;
  logic signed [SUM_W-1:0] sum_s1;
  logic signed [STEP_W-1:0] step_s2;
  logic signed [STEP_W-1:0] dc_next;

  // Rounded estimate
  assign dc_round = (DC_W - DC_FRAC + 1)'((32'(dc_q) + 32'sd32768) >>> DC_FRAC);

  // Subtract and saturate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_s1_q <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        sample_s1_q[lane] <= saturate_sample((BASE_W + 1)'($signed(in_sample_s0[lane])) - dc_round);
      end
    end
  end

  // Word sum
  always_comb begin
    sum_s1 = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      sum_s1 = sum_s1 + SUM_W'($signed(sample_s1_q[lane]));
    end
  end

  // The loop step is shifted a stage early, so the loop holds only the add
  assign step_s2 = (STEP_W'(sum_s2_q) <<< (DC_FRAC - 3)) >>> shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_s2_q  <= '0;
      sum_s3_q  <= '0;
      step_s3_q <= '0;
    end else begin
      sum_s2_q  <= sum_s1;
      sum_s3_q  <= sum_s2_q;
      step_s3_q <= step_s2;
    end
  end

  // Loop update
  assign dc_next = STEP_W'(dc_q) + step_s3_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_q <= '0;
    end else if (start) begin
      dc_q <= '0;
    end else if (update_s3) begin
      dc_q <= saturate_dc(dc_next);
    end
  end

  assign base_agc_sample_s1 = sample_s1_q;
  assign base_ta_sum_s2 = sum_s2_q;
  assign base_ta_sum_s3 = sum_s3_q;

  function automatic logic signed [BASE_W-1:0] saturate_sample(input logic signed [BASE_W:0] value);
    if (value > 127) return 8'sd127;
    if (value < -128) return -8'sd128;
    return value[BASE_W-1:0];
  endfunction

  function automatic logic signed [DC_W-1:0] saturate_dc(input logic signed [STEP_W-1:0] value);
    if (value > STEP_W'((1 <<< (DC_W - 1)) - 1)) return {1'b0, {(DC_W - 1) {1'b1}}};
    if (value < -STEP_W'(1 <<< (DC_W - 1))) return {1'b1, {(DC_W - 1) {1'b0}}};
    return value[DC_W-1:0];
  endfunction

endmodule
