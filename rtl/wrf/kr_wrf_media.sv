// Media-order readout of one interleave group through a transpose stage.
// A group is 24 media rows of all 195 written circulants. We read one even and one odd
// circulant word per cycle, keep the 24-bit block that the skew assigns to this group,
// and store it as one column of the staging array. A load copies the staging array into
// the emit register, which then shifts out eight media bits per cycle in row order.
module kr_wrf_media
  import kr_pkg::*;
  import kr_code_pkg::*;
#(
    parameter int unsigned ADDR_W = 7
) (
    input  logic                 clk,
    input  logic                 rst_n,
    // staging fill
    input  logic                 fill_start,
    input  logic [          2:0] fill_group,
    input  logic                 fill_abort,
    output logic                 fill_done,
    // codeword buffer read port, even and odd bank at one address
    output logic                 rd_en,
    output logic [   ADDR_W-1:0] rd_addr,
    input  logic [CIRC_BITS-1:0] rd_even_data,
    input  logic [CIRC_BITS-1:0] rd_odd_data,
    // media bits
    input  logic                 emit_load,
    input  logic                 emit_shift,
    output logic [    LANES-1:0] emit_bits
);

  localparam int unsigned PAIRS = CODE_CIRCS / 2;
  localparam int unsigned GROUP_BITS = ILV_GROUP_ROWS * MEDIA_CIRCS;
  localparam int unsigned BLOCK_W = $clog2(LLR_BLOCKS);

  logic active_q;
  logic [ADDR_W-1:0] pair_q;
  logic [BLOCK_W-1:0] group_q;

  logic s1_valid_q;
  logic [ADDR_W-1:0] s1_pair_q;
  logic [BLOCK_W-1:0] s1_even_block_q;
  logic [BLOCK_W-1:0] s1_odd_block_q;

  logic s2_valid_q;
  logic [ADDR_W-1:0] s2_pair_q;
  logic [ILV_GROUP_ROWS-1:0] s2_even_q;
  logic [ILV_GROUP_ROWS-1:0] s2_odd_q;

  logic [BLOCK_W-1:0] skew_rom[2**(ADDR_W+1)];
  logic [ILV_GROUP_ROWS-1:0] stage_q[MEDIA_CIRCS];
  logic [GROUP_BITS-1:0] emit_q;

  // Read sequencing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      pair_q     <= '0;
      group_q    <= '0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      if (fill_start) begin
        active_q <= 1'b1;
        pair_q   <= '0;
        group_q  <= fill_group;
      end else if (fill_abort) begin
        active_q <= 1'b0;
      end else if (active_q) begin
        pair_q <= pair_q + 1'b1;
        if (pair_q == ADDR_W'(PAIRS - 1)) active_q <= 1'b0;
      end
      s1_valid_q <= active_q && !fill_start && !fill_abort;
      s2_valid_q <= s1_valid_q && !fill_start && !fill_abort;
    end
  end

  assign rd_en   = active_q;
  assign rd_addr = pair_q;

  // Skew table padded to a power of two, so no read can pass its end
  for (genvar c = 0; c < 2 ** (ADDR_W + 1); c++) begin : g_skew
    if (c < CODE_CIRCS) begin : g_entry
      assign skew_rom[c] = BLOCK_W'(ILV_SKEW[c]);
    end else begin : g_pad
      assign skew_rom[c] = '0;
    end
  end

  // The group of rows 24g to 24g+23 sits in block (g + skew) mod 8 of every circulant
  always_ff @(posedge clk) begin
    if (active_q) begin
      s1_pair_q       <= pair_q;
      s1_even_block_q <= group_q + skew_rom[{pair_q, 1'b0}];
      s1_odd_block_q  <= group_q + skew_rom[{pair_q, 1'b1}];
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_pair_q <= s1_pair_q;
      s2_even_q <= rd_even_data[s1_even_block_q*ILV_GROUP_ROWS+:ILV_GROUP_ROWS];
      s2_odd_q  <= rd_odd_data[s1_odd_block_q*ILV_GROUP_ROWS+:ILV_GROUP_ROWS];
    end
  end

  // Staging columns in media column order, circulant 171 has no column
  for (genvar p = 0; p < MEDIA_CIRCS; p++) begin : g_column
    localparam int unsigned CIRCULANT = (p < SHORT_CIRC) ? p : p + 1;
    always_ff @(posedge clk) begin
      if (s2_valid_q && s2_pair_q == ADDR_W'(CIRCULANT / 2)) begin
        stage_q[p] <= (CIRCULANT % 2 == 1) ? s2_odd_q : s2_even_q;
      end
    end
  end

  assign fill_done = s2_valid_q && (s2_pair_q == ADDR_W'(PAIRS - 1));

  // Emit register, media bit 195*row + column of the group
  always_ff @(posedge clk) begin
    if (emit_load) begin
      for (int row = 0; row < int'(ILV_GROUP_ROWS); row++) begin
        for (int p = 0; p < int'(MEDIA_CIRCS); p++) begin
          emit_q[row*MEDIA_CIRCS+p] <= stage_q[p][row];
        end
      end
    end else if (emit_shift) begin
      emit_q <= emit_q >> LANES;
    end
  end

  assign emit_bits = emit_q[LANES-1:0];

endmodule
