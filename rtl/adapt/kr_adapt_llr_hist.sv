// LLR magnitude histogram of the inline bank, sixteen LLRs per beat into one
// saturating counter per magnitude. In sector mode each sector's counts are
// copied to a snapshot at the sector's last beat and the counters restart, so
// the registers show the last complete sector.
module kr_adapt_llr_hist
  import kr_pkg::*;
#(
    parameter int unsigned LLR_W = 6,
    localparam int unsigned BEAT_LANES = 2 * LANES,
    localparam int unsigned BINS_MAX = 1 << (LLR_W_MAX - 1),
    localparam int unsigned COUNT_W = 32,
    localparam int unsigned SNAPSHOT_W = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                             idet_sync_valid,
    input logic                             idet_sync_ready,
    input logic [BEAT_LANES-1:0][LLR_W-1:0] idet_sync_llr,

    input  logic                             accumulate,
    input  logic                             hist_clear,
    output logic [BINS_MAX-1:0][COUNT_W-1:0] hist_count
);

  localparam int unsigned BINS = 1 << (LLR_W - 1);
  localparam int unsigned BIN_W = LLR_W - 1;
  localparam int unsigned HIT_W = $clog2(BEAT_LANES + 1);
  localparam int unsigned SECTOR_BEATS = SECTOR_BITS / BEAT_LANES;
  localparam int unsigned BEAT_W = $clog2(SECTOR_BEATS);

  // Sector count, cleared only by reset so that it stays with the stream
  logic              beat_take;
  logic [BEAT_W-1:0] beat_q;
  logic              sector_end;

  assign beat_take  = idet_sync_valid && idet_sync_ready;
  assign sector_end = beat_q == BEAT_W'(SECTOR_BEATS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (beat_take) begin
      beat_q <= sector_end ? '0 : beat_q + 1'b1;
    end
  end

  // Input register
  logic                             valid_s1_q;
  logic                             end_s1_q;
  logic [BEAT_LANES-1:0][LLR_W-1:0] llr_s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      end_s1_q   <= 1'b0;
    end else begin
      valid_s1_q <= beat_take && !hist_clear;
      end_s1_q   <= beat_take && sector_end && !hist_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      llr_s1_q <= idet_sync_llr;
    end
  end

  // Bin of each LLR. The most negative code has no positive twin, so its
  // magnitude is clamped into the last bin.
  logic                             valid_s2_q;
  logic                             end_s2_q;
  logic [BEAT_LANES-1:0][BIN_W-1:0] bin_s2_q;
  logic [BEAT_LANES-1:0][LLR_W-1:0] magnitude;

  always_comb begin
    for (int lane = 0; lane < BEAT_LANES; lane++) begin
      magnitude[lane] = llr_s1_q[lane][LLR_W-1] ? -llr_s1_q[lane] : llr_s1_q[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
      end_s2_q   <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q && !hist_clear;
      end_s2_q   <= end_s1_q && !hist_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      for (int lane = 0; lane < BEAT_LANES; lane++) begin
        bin_s2_q[lane] <= magnitude[lane][LLR_W-1] ? '1 : magnitude[lane][BIN_W-1:0];
      end
    end
  end

  // LLRs per bin, and the sector end beside them
  logic                       valid_s3;
  logic                       end_s3_q;
  logic [BINS-1:0][HIT_W-1:0] hits_s3;

  kr_adapt_bin_hits #(
      .IN_LANES(BEAT_LANES),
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_s3_q <= 1'b0;
    end else begin
      end_s3_q <= end_s2_q && !hist_clear;
    end
  end

  // Live counters and snapshots
  logic [BINS-1:0][   COUNT_W-1:0] count_q;
  logic [BINS-1:0][SNAPSHOT_W-1:0] snapshot_q;
  logic                            snapshot_take;

  assign snapshot_take = end_s3_q && !accumulate;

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
      .restart   (snapshot_take),
      .count     (count_q)
  );

  // The snapshot saturates at 16 bits, so it only needs the low half of the
  // sum and whether the high half is in use
  logic [BINS-1:0][  SNAPSHOT_W:0] low_sum;
  logic [BINS-1:0][SNAPSHOT_W-1:0] snapshot;

  always_comb begin
    for (int bin = 0; bin < BINS; bin++) begin
      low_sum[bin] = {1'b0, count_q[bin][SNAPSHOT_W-1:0]} +
          (SNAPSHOT_W + 1)'(valid_s3 ? hits_s3[bin] : '0);
      if (count_q[bin][COUNT_W-1:SNAPSHOT_W] != '0 || low_sum[bin][SNAPSHOT_W]) begin
        snapshot[bin] = '1;
      end else begin
        snapshot[bin] = low_sum[bin][SNAPSHOT_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q <= '0;
    end else if (hist_clear) begin
      snapshot_q <= '0;
    end else if (snapshot_take) begin
      snapshot_q <= snapshot;
    end
  end

  always_comb begin
    hist_count = '0;
    for (int bin = 0; bin < BINS; bin++) begin
      hist_count[bin] = accumulate ? count_q[bin] : COUNT_W'(snapshot_q[bin]);
    end
  end

endmodule
