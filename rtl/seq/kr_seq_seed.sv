// Two-stage scrambler seed pipeline for accepted descriptors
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

  logic                 valid_s1;
  logic [         31:0] mixed_s1;
  logic [CMD_TAG_W-1:0] tag_s1;
  logic                 write_s1;
  logic [    TAG_W-1:0] lba_tag_s1;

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
      mixed_s1   <= seed_mix_a(in_lba, in_key);
      tag_s1     <= in_tag;
      write_s1   <= in_write;
      lba_tag_s1 <= in_lba[TAG_W-1:0];
    end
  end

  // Stage 2: xorshift and offset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      out_seed    <= seed_mix_b(mixed_s1);
      out_tag     <= tag_s1;
      out_write   <= write_s1;
      out_lba_tag <= lba_tag_s1;
    end
  end

endmodule
