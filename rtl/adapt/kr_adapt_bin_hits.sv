// Lanes per histogram bin, one registered count per bin and cycle.
module kr_adapt_bin_hits #(
    parameter int unsigned IN_LANES = 8,
    parameter int unsigned BINS = 16,
    localparam int unsigned BIN_W = $clog2(BINS),
    localparam int unsigned HIT_W = $clog2(IN_LANES + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                           bin_valid,
    input logic [IN_LANES-1:0][BIN_W-1:0] bin_index,
    input logic                           hist_clear,

    output logic                       hits_valid,
    output logic [BINS-1:0][HIT_W-1:0] hits
);

  logic                       hits_valid_q;
  logic [BINS-1:0][HIT_W-1:0] hits_next;
  logic [BINS-1:0][HIT_W-1:0] hits_q;

  // Lane count per bin
  always_comb begin
    for (int bin = 0; bin < BINS; bin++) begin
      hits_next[bin] = '0;
      for (int lane = 0; lane < IN_LANES; lane++) begin
        hits_next[bin] = hits_next[bin] + HIT_W'(bin_index[lane] == BIN_W'(bin));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hits_valid_q <= 1'b0;
    end else begin
      hits_valid_q <= bin_valid && !hist_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (bin_valid) begin
      hits_q <= hits_next;
    end
  end

  assign hits_valid = hits_valid_q;
  assign hits       = hits_q;

endmodule
