// Two-stage scrambler seed pipeline for accepted descriptors.
// The add of seed_mix_a is split in carry-select form: the first stage adds
// the low halves and both outcomes of the high halves, and the second stage
// picks one by the low carry before seed_mix_b. A 32-bit add and the
// descriptor mux do not fit one cycle together.
module kr_seq_seed (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  logic [                 47:0] in_lba,
    input  logic [                 63:0] in_key,
    input  logic [kr_pkg::CMD_TAG_W-1:0] in_tag,
    input  logic                         in_write,
    output logic                         out_valid,
    output logic [   kr_pkg::LFSR_W-1:0] out_seed,
    output logic [kr_pkg::CMD_TAG_W-1:0] out_tag,
    output logic                         out_write,
    output logic [    kr_pkg::TAG_W-1:0] out_lba_tag
);
  import kr_pkg::*;

  localparam int unsigned HALF_W = 16;

  logic                 valid_s1;
  logic [     HALF_W:0] low_s1;
  logic [   HALF_W-1:0] high_s1;
  logic [   HALF_W-1:0] high_carry_s1;
  logic [CMD_TAG_W-1:0] tag_s1;
  logic                 write_s1;
  logic [    TAG_W-1:0] lba_tag_s1;

  logic [         31:0] term_a;
  logic [         31:0] term_b;
  logic [         31:0] mixed;

  // Terms of seed_mix_a
  assign term_a = in_lba[31:0] ^ in_key[31:0];
  assign term_b = in_key[63:32] ^ {16'h0000, in_lba[47:32]};

  // Stage 1: key and LBA
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      low_s1        <= (HALF_W + 1)'(term_a[HALF_W-1:0]) + (HALF_W + 1)'(term_b[HALF_W-1:0]);
      high_s1       <= term_a[31:HALF_W] + term_b[31:HALF_W];
      high_carry_s1 <= term_a[31:HALF_W] + term_b[31:HALF_W] + HALF_W'(1);
      tag_s1        <= in_tag;
      write_s1      <= in_write;
      lba_tag_s1    <= in_lba[TAG_W-1:0];
    end
  end

  // Stage 2: carry select, xorshift and offset
  assign mixed = {low_s1[HALF_W] ? high_carry_s1 : high_s1, low_s1[HALF_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      out_seed    <= seed_mix_b(mixed);
      out_tag     <= tag_s1;
      out_write   <= write_s1;
      out_lba_tag <= lba_tag_s1;
    end
  end

endmodule
