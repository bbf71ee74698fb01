// Saturating histogram counters, one add of a bin's lane count per cycle. The
// add is split into a low and a high half, and the high half is formed with and
// without the carry so that only the low carry selects between them, because
// one 32-bit carry chain with the saturation behind it is too long for the
// channel clock.
module kr_adapt_bin_count #(
    parameter int unsigned BINS = 16,
    parameter int unsigned HIT_W = 4,
    parameter int unsigned COUNT_W = 32,
    parameter int unsigned LOW_W = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                       hits_valid,
    input logic [BINS-1:0][HIT_W-1:0] hits,
    input logic                       clear,
    input logic                       restart,

    output logic [BINS-1:0][COUNT_W-1:0] count
);

  localparam int unsigned HIGH_W = COUNT_W - LOW_W;

  logic [BINS-1:0][  HIT_W-1:0] addend;
  logic [BINS-1:0][    LOW_W:0] low_sum;
  logic [BINS-1:0][ HIGH_W-1:0] high_plain;
  logic [BINS-1:0][ HIGH_W-1:0] high_carry;
  logic [BINS-1:0]              high_full;
  logic [BINS-1:0][COUNT_W-1:0] count_next;
  logic [BINS-1:0][COUNT_W-1:0] count_q;

  // Carry-select add
  always_comb begin
    for (int bin = 0; bin < BINS; bin++) begin
      addend[bin] = hits_valid ? hits[bin] : '0;
      low_sum[bin] = {1'b0, count_q[bin][LOW_W-1:0]} + (LOW_W + 1)'(addend[bin]);
      high_plain[bin] = count_q[bin][COUNT_W-1:LOW_W];
      high_carry[bin] = count_q[bin][COUNT_W-1:LOW_W] + HIGH_W'(1);
      high_full[bin] = &count_q[bin][COUNT_W-1:LOW_W];
    end
  end

  // Saturation
  always_comb begin
    for (int bin = 0; bin < BINS; bin++) begin
      if (low_sum[bin][LOW_W] && high_full[bin]) begin
        count_next[bin] = '1;
      end else if (low_sum[bin][LOW_W]) begin
        count_next[bin] = {high_carry[bin], low_sum[bin][LOW_W-1:0]};
      end else begin
        count_next[bin] = {high_plain[bin], low_sum[bin][LOW_W-1:0]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear || restart) begin
      count_q <= '0;
    end else if (hits_valid) begin
      count_q <= count_next;
    end
  end

  assign count = count_q;

endmodule
