// Error magnitude histogram, eight errors per cycle into 16 saturating counters.
// Each word is binned per lane, each bin counts its lanes, and each counter
// then makes one add per cycle. A clear empties the counters and the pipeline
// together, so a word is counted only if it arrives after the clear.
module kr_adapt_hist
  import kr_pkg::*;
#(
    localparam int unsigned BINS = 16,
    localparam int unsigned BIN_W = $clog2(BINS),
    localparam int unsigned HIT_W = $clog2(LANES + 1),
    localparam int unsigned COUNT_W = 32
) (
    input logic clk,
    input logic rst_n,

    input logic                       tr_adapt_valid,
    input logic [LANES-1:0][EQ_W-1:0] tr_adapt_error,

    input  logic                         hist_clear,
    output logic [BINS-1:0][COUNT_W-1:0] hist_count
);

  // Bins are 4 codes wide and the last one is open
  localparam int unsigned BIN_SHIFT = 2;

  logic                        valid_s1_q;
  logic [LANES-1:0][ EQ_W-1:0] error_s1_q;
  logic [LANES-1:0][ EQ_W-1:0] magnitude;
  logic                        valid_s2_q;
  logic [LANES-1:0][BIN_W-1:0] bin_s2_q;
  logic                        valid_s3;
  logic [ BINS-1:0][HIT_W-1:0] hits_s3;

  // Input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= tr_adapt_valid && !hist_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (tr_adapt_valid) begin
      error_s1_q <= tr_adapt_error;
    end
  end

  // Magnitude and bin per lane. -128 has magnitude 128, which is 8'h80 here
  // and falls in the open bin like every magnitude of 64 and above.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      magnitude[lane] = error_s1_q[lane][EQ_W-1] ? -error_s1_q[lane] : error_s1_q[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q && !hist_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (magnitude[lane][EQ_W-1:BIN_SHIFT+BIN_W] != '0) begin
          bin_s2_q[lane] <= BIN_W'(BINS - 1);
        end else begin
          bin_s2_q[lane] <= magnitude[lane][BIN_SHIFT+:BIN_W];
        end
      end
    end
  end

  // Lanes per bin
  kr_adapt_bin_hits #(
      .IN_LANES(LANES),
      .BINS    (BINS)
  ) u_bin_hits (
      .clk       (clk),
      .rst_n     (rst_n),
      .bin_valid (valid_s2_q),
      .bin_index (bin_s2_q),
      .hist_clear(hist_clear),
      .hits_valid(valid_s3),
      .hits      (hits_s3)
  );

  // Saturating counters
  kr_adapt_bin_count #(
      .BINS   (BINS),
      .HIT_W  (HIT_W),
      .COUNT_W(COUNT_W)
  ) u_bin_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .hits_valid(valid_s3),
      .hits      (hits_s3),
      .clear     (hist_clear),
      .restart   (1'b0),
      .count     (hist_count)
  );

endmodule
