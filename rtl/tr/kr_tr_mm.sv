// 8-way Mueller-Muller timing error on equalized samples and ideal samples
module kr_tr_mm
  import kr_pkg::*;
#(
    parameter int unsigned PD_W = 10,
    parameter int unsigned MM_SHIFT = 6
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  logic                              in_flag,
    input  logic signed [LANES-1:0][EQ_W-1:0] in_sample,
    input  logic signed [LANES-1:0][EQ_W-1:0] in_ideal,
    output logic                              pd_valid,
    output logic                              pd_flag,
    output logic signed [ PD_W-1:0]           pd_error
);

  localparam int unsigned PRODUCT_W = 2 * EQ_W + 1;
  localparam int unsigned SUM_W = PRODUCT_W + $clog2(LANES);

  logic signed [EQ_W-1:0] last_sample_q;
  logic signed [EQ_W-1:0] last_ideal_q;
  logic signed [LANES-1:0][PRODUCT_W-1:0] term_q;
  logic signed [SUM_W-1:0] sum_d;
  logic signed [SUM_W-1:0] scaled_d;
  logic [1:0] valid_q;
  logic [1:0] flag_q;

  // Lane 0 pairs with lane 7 of the previous word
  always_ff @(posedge clk) begin
    if (in_valid) begin
      last_sample_q <= in_sample[LANES-1];
      last_ideal_q  <= in_ideal[LANES-1];
      for (int unsigned i = 0; i < LANES; i++) begin
        if (i == 0) begin
          term_q[i] <= PRODUCT_W'(last_sample_q * signed'(in_ideal[0])) -
              PRODUCT_W'(signed'(in_sample[0]) * last_ideal_q);
        end else begin
          term_q[i] <= PRODUCT_W'(signed'(in_sample[i-1]) * signed'(in_ideal[i])) -
              PRODUCT_W'(signed'(in_sample[i]) * signed'(in_ideal[i-1]));
        end
      end
    end
  end

  // Sum, scale to quarter codes and saturate
  always_comb begin
    sum_d = '0;
    for (int unsigned i = 0; i < LANES; i++) sum_d = sum_d + SUM_W'(signed'(term_q[i]));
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

  assign pd_valid = valid_q[1];
  assign pd_flag  = flag_q[1];

endmodule
