// Output check of one result buffer: descrambles the payload, runs the zlib
// CRC-32 over the 4,096 user bytes and compares the stored CRC and tag.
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

  // CRC over the user data
  logic [CRC_W-1:0] crc_q;
  logic [CRC_W-1:0] crc_next;
  logic [TAG_W-1:0] tag_q;

  kr_sched_crc u_crc (
      .crc     (crc_q),
      .data    (piece_data),
      .crc_next(crc_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= '1;
      tag_q <= '0;
    end else if (start) begin
      crc_q <= '1;
      tag_q <= tag;
    end else if (piece_valid && !piece_last) begin
      crc_q <= crc_next;
    end
  end

  // Compare on the last piece
  logic crc_good;
  logic tag_good;

  assign crc_good = (piece_data[CRC_W-1:0] == ~crc_q);
  assign tag_good = (piece_data[CRC_W+:TAG_W] == tag_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done   <= 1'b0;
      status <= ST_OK;
    end else begin
      done <= piece_valid && piece_last;
      if (piece_valid && piece_last) begin
        status <= !crc_good ? ST_CRC_FAIL : (!tag_good ? ST_TAG_MISMATCH : ST_OK);
      end
    end
  end

  assign busy = reader_busy || done;

endmodule
