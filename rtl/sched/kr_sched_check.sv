// Output check of one result buffer: descrambles the payload, runs the zlib
// CRC-32 over the 4,096 user bytes and compares the stored CRC and tag. Each
// piece is registered and its CRC data term computed in the next stage, so the
// CRC loop holds only the register's own map and the result comes two cycles
// after the last piece.
module kr_sched_check
  import kr_pkg::*;
#(
    parameter int unsigned WORDS = 86
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start,
    input  logic    [       LFSR_W-1:0] seed,
    input  logic    [        TAG_W-1:0] tag,
    output logic                        busy,
    output logic                        ram_en,
    output logic    [$clog2(WORDS)-1:0] ram_addr,
    input  logic    [     3*AXIS_W-1:0] ram_rdata,
    output logic                        done,
    output status_e                     status
);

  localparam int unsigned PIECES = USER_BEATS + 1;

  logic              piece_valid;
  logic [AXIS_W-1:0] piece_data;
  logic              piece_last;
  logic              reader_busy;

  kr_sched_read #(
      .PIECES(PIECES),
      .WORDS (WORDS)
  ) u_read (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .seed       (seed),
      .busy       (reader_busy),
      .ram_en     (ram_en),
      .ram_addr   (ram_addr),
      .ram_rdata  (ram_rdata),
      .piece_valid(piece_valid),
      .piece_ready(1'b1),
      .piece_data (piece_data),
      .piece_last (piece_last)
  );

  // Piece and data term stages
  logic              piece_valid_s1;
  logic              piece_last_s1;
  logic [AXIS_W-1:0] piece_data_s1;
  logic              term_valid_s2;
  logic              term_last_s2;
  logic [ CRC_W-1:0] term_s2;
  logic [ CRC_W-1:0] stored_crc_s2;
  logic [ TAG_W-1:0] stored_tag_s2;
  logic [ CRC_W-1:0] crc_q;
  logic [ CRC_W-1:0] crc_shifted;
  logic [ CRC_W-1:0] data_term;
  logic [ TAG_W-1:0] tag_q;

  kr_crc32 u_crc (
      .crc        (crc_q),
      .data       (piece_data_s1),
      .crc_shifted(crc_shifted),
      .data_term  (data_term)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_valid_s1 <= 1'b0;
      piece_last_s1  <= 1'b0;
      term_valid_s2  <= 1'b0;
      term_last_s2   <= 1'b0;
    end else begin
      piece_valid_s1 <= piece_valid;
      piece_last_s1  <= piece_valid && piece_last;
      term_valid_s2  <= piece_valid_s1;
      term_last_s2   <= piece_last_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (piece_valid) begin
      piece_data_s1 <= piece_data;
    end
    if (piece_valid_s1) begin
      term_s2       <= data_term;
      stored_crc_s2 <= piece_data_s1[CRC_W-1:0];
      stored_tag_s2 <= piece_data_s1[CRC_W+:TAG_W];
    end
  end

  // CRC over the user data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= '1;
      tag_q <= '0;
    end else if (start) begin
      crc_q <= '1;
      tag_q <= tag;
    end else if (term_valid_s2 && !term_last_s2) begin
      crc_q <= crc_shifted ^ term_s2;
    end
  end

  // Compare on the last piece
  logic crc_good;
  logic tag_good;

  assign crc_good = (stored_crc_s2 == ~crc_q);
  assign tag_good = (stored_tag_s2 == tag_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done   <= 1'b0;
      status <= ST_OK;
    end else begin
      done <= term_valid_s2 && term_last_s2;
      if (term_valid_s2 && term_last_s2) begin
        status <= !crc_good ? ST_CRC_FAIL : (!tag_good ? ST_TAG_MISMATCH : ST_OK);
      end
    end
  end

  assign busy = reader_busy || piece_valid_s1 || term_valid_s2 || done;

endmodule
