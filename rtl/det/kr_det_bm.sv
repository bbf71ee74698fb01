// Branch metrics of one detector recursion, four cycles after their sample. The
// ideal samples are computed once per block from the segment's taps, and only 16
// are kept because the upper 16 branches are their complements.
module kr_det_bm
  import kr_pkg::*;
#(
    parameter  int unsigned LLR_W    = 6,
    localparam int unsigned BRANCHES = 32,
    localparam int unsigned BM_W     = 10
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        table_load,
    input  logic        [TARGET_TAPS-1:0][TARGET_W-1:0] table_target,
    input  logic                                        sample_valid,
    input  logic signed [       EQ_W-1:0]               sample_value,
    input  logic                                        sample_erased,
    input  logic signed [      LLR_W-1:0]               sample_apriori,
    input  logic        [            7:0]               sample_scale,
    output logic        [   BRANCHES-1:0][    BM_W-1:0] metric_q,
    output logic signed [      LLR_W-1:0]               apriori_q
);

  localparam int unsigned HALF = BRANCHES / 2;
  localparam int unsigned IDEAL_W = 11;
  localparam int unsigned DIFF_W = 12;
  localparam int unsigned ERR_W = 8;
  localparam int unsigned SCALE_W = 8;
  localparam int unsigned WEIGHTED_W = ERR_W + SCALE_W;
  localparam int unsigned PART_W = WEIGHTED_W / 2;
  localparam int unsigned DIST_W = 8;
  localparam int unsigned DIST_SHIFT = 13;
  localparam int unsigned UPPER_W = DIST_SHIFT - PART_W + DIST_W;
  localparam logic [DIST_W-1:0] DIST_MAX = '1;
  localparam logic [ERR_W-1:0] ERR_MAX = '1;

  typedef logic signed [IDEAL_W-1:0] ideal_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  // Ideal samples of branches 0 to 15
  ideal_t [HALF-1:0] ideal_q;
  ideal_t [HALF-1:0] ideal_next;

  always_comb begin
    for (int j = 0; j < HALF; j++) begin
      ideal_next[j] = '0;
      for (int n = 0; n < TARGET_TAPS; n++) begin
        if (((j >> n) & 1) != 0) begin
          ideal_next[j] = ideal_next[j] + ideal_t'($signed(table_target[n]));
        end else begin
          ideal_next[j] = ideal_next[j] - ideal_t'($signed(table_target[n]));
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ideal_q <= '0;
    end else if (table_load) begin
      ideal_q <= ideal_next;
    end
  end

  // Stage valids
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
    end else begin
      valid_s2 <= sample_valid;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
    end
  end

  // Error magnitudes, clipped
  function automatic logic [ERR_W-1:0] clip_magnitude(input diff_t value);
    diff_t magnitude;
    magnitude = (value < 0) ? -value : value;
    return (magnitude > diff_t'(ERR_MAX)) ? ERR_MAX : magnitude[ERR_W-1:0];
  endfunction

  logic        [BRANCHES-1:0][ERR_W-1:0] err_s2;
  logic                                  erased_s2;
  logic signed [   LLR_W-1:0]            apriori_s2;
  logic        [         7:0]            scale_s2;

  always_ff @(posedge clk) begin
    if (sample_valid) begin
      for (int j = 0; j < HALF; j++) begin
        err_s2[j] <= clip_magnitude(diff_t'(sample_value) - diff_t'(ideal_q[j]));
        err_s2[BRANCHES-1-j] <= clip_magnitude(diff_t'(sample_value) + diff_t'(ideal_q[j]));
      end
      erased_s2  <= sample_erased;
      apriori_s2 <= sample_apriori;
      scale_s2   <= sample_scale;
    end
  end

  // Three times the scale, for the radix-4 digits of the error
  logic [SCALE_W+1:0] scale_triple_s2;

  always_ff @(posedge clk) begin
    if (sample_valid) begin
      scale_triple_s2 <= (SCALE_W + 2)'(sample_scale) + (SCALE_W + 2)'({sample_scale, 1'b0});
    end
  end

  // Error times scale. The scale reaches all 32 branches, so we take its
  // product here and multiply by the error once more in the next stage, where
  // no operand fans out to every multiplier. Each radix-4 digit of the error
  // selects 0, 1, 2 or 3 times the scale, so the scale's fan-out tree feeds
  // plain selects and not the recoding of a multiplier.
  function automatic logic [WEIGHTED_W-1:0] scale_times(input logic [ERR_W-1:0] error,
                                                        input logic [SCALE_W-1:0] scale,
                                                        input logic [SCALE_W+1:0] scale_triple);
    logic [WEIGHTED_W-1:0] sum;
    sum = '0;
    for (int k = 0; k < ERR_W / 2; k++) begin
      logic [SCALE_W+1:0] single;
      logic [SCALE_W+1:0] multiple;
      single = error[2*k] ? (SCALE_W + 2)'(scale) : '0;
      multiple = error[2*k+1] ? (error[2*k] ? scale_triple : (SCALE_W + 2)'({scale, 1'b0})) : single;
      sum = sum + (WEIGHTED_W'(multiple) << (2 * k));
    end
    return sum;
  endfunction

  logic        [BRANCHES-1:0][     ERR_W-1:0] err_s3;
  logic        [BRANCHES-1:0][WEIGHTED_W-1:0] weighted_s3;
  logic                                       erased_s3;
  logic signed [   LLR_W-1:0]                 apriori_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      for (int j = 0; j < BRANCHES; j++) begin
        err_s3[j]      <= err_s2[j];
        weighted_s3[j] <= scale_times(err_s2[j], scale_s2, scale_triple_s2);
      end
      erased_s3  <= erased_s2;
      apriori_s3 <= apriori_s2;
    end
  end

  // Scaled distances. We multiply the error by the two bytes of the weighted
  // error apart and add the two products in the metric stage, so neither stage
  // holds a whole 8 by 16 product. The low byte of the lower product cannot
  // carry into the kept bits, and the upper product keeps its bits below the
  // clip and an overflow flag.
  logic        [BRANCHES-1:0][UPPER_W-1:0] upper_s4;
  logic        [BRANCHES-1:0]              upper_over_s4;
  logic        [BRANCHES-1:0][ PART_W-1:0] lower_s4;
  logic                                    erased_s4;
  logic signed [   LLR_W-1:0]              apriori_s4;

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      for (int j = 0; j < BRANCHES; j++) begin
        logic [WEIGHTED_W-1:0] upper;
        upper = WEIGHTED_W'(err_s3[j]) * WEIGHTED_W'(weighted_s3[j][WEIGHTED_W-1:PART_W]);
        upper_s4[j] <= upper[UPPER_W-1:0];
        upper_over_s4[j] <= (upper[WEIGHTED_W-1:UPPER_W] != '0);
        lower_s4[j] <= PART_W'(
            (WEIGHTED_W'(err_s3[j]) * WEIGHTED_W'(weighted_s3[j][PART_W-1:0])) >> PART_W);
      end
      erased_s4  <= erased_s3;
      apriori_s4 <= apriori_s3;
    end
  end

  // Branch metrics, a-priori term minus the clipped distance
  logic        [BRANCHES-1:0][DIST_W-1:0] dist_s4;
  logic signed [    BM_W-1:0]             prior_zero_s4;
  logic signed [    BM_W-1:0]             prior_one_s4;

  always_comb begin
    for (int j = 0; j < BRANCHES; j++) begin
      logic [UPPER_W:0] sum;
      sum = (UPPER_W + 1)'(upper_s4[j]) + (UPPER_W + 1)'(lower_s4[j]);
      if (erased_s4) begin
        dist_s4[j] = '0;
      end else if (upper_over_s4[j] || sum[UPPER_W]) begin
        dist_s4[j] = DIST_MAX;
      end else begin
        dist_s4[j] = sum[UPPER_W-1:UPPER_W-DIST_W];
      end
    end
  end

  assign prior_zero_s4 = BM_W'(apriori_s4);
  assign prior_one_s4  = -BM_W'(apriori_s4);

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      for (int j = 0; j < BRANCHES; j++) begin
        metric_q[j] <= (((j & 1) == 0) ? prior_zero_s4 : prior_one_s4) - BM_W'(dist_s4[j]);
      end
      apriori_q <= apriori_s4;
    end
  end

endmodule
