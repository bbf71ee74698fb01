// Double-buffered transposer between media order and LLR words.
// Entry l of a 24-row group sits at address l/16 of bank l%16 in half g%2. The
// media side moves up to MEDIA_LANES consecutive entries per cycle, one per
// bank, and the word side moves the 24 rows of one column in two cycles (rows
// 0 to 15, then 16 to 23), again one per bank because 195 is 3 modulo 16.
module kr_ilv_transpose
  import kr_pkg::*;
#(
    parameter  int unsigned LLR_W       = 6,
    parameter  int unsigned MEDIA_LANES = 16,
    localparam int unsigned LOCAL_W     = 14,
    localparam int unsigned COLUMN_W    = 8
) (
    input logic clk,

    // media side, up to MEDIA_LANES consecutive entries
    input  logic                                     media_en,
    input  logic                                     media_we,
    input  logic                                     media_half,
    input  logic signed [    LOCAL_W-1:0]            media_local,
    input  logic        [MEDIA_LANES-1:0]            media_mask,
    input  logic        [MEDIA_LANES-1:0][LLR_W-1:0] media_wdata,
    output logic        [MEDIA_LANES-1:0][LLR_W-1:0] media_rdata,

    // word side, one column in two phases
    input  logic                                 word_en,
    input  logic                                 word_we,
    input  logic                                 word_half,
    input  logic                                 word_phase,
    input  logic [      COLUMN_W-1:0]            word_column,
    input  logic [LLR_WORD_LANES-1:0][LLR_W-1:0] word_wdata,
    output logic [LLR_WORD_LANES-1:0][LLR_W-1:0] word_rdata
);

  localparam int unsigned BANKS = 16;
  localparam int unsigned GROUP = ILV_GROUP_ROWS * MEDIA_CIRCS;
  localparam int unsigned DEPTH = (GROUP + BANKS - 1) / BANKS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  typedef logic [BANKS-1:0][ADDR_W-1:0] bank_addr_t;

  bank_addr_t media_addr[2];
  logic [1:0][BANKS-1:0] media_bank_en;
  logic [1:0][BANKS-1:0][LLR_W-1:0] media_bank_wdata;
  bank_addr_t word_addr;
  logic [BANKS-1:0] word_bank_en;
  logic [BANKS-1:0][LLR_W-1:0] word_bank_wdata;
  logic [1:0][BANKS-1:0] bank_en;
  logic [1:0][BANKS-1:0] bank_we;
  bank_addr_t bank_addr[2];
  logic [1:0][BANKS-1:0][LLR_W-1:0] bank_wdata;
  logic [1:0][BANKS-1:0][LLR_W-1:0] bank_rdata;

  logic [BANKS-1:0] media_mask_wide;
  logic [BANKS-1:0][LLR_W-1:0] media_wdata_wide;

  assign media_mask_wide  = BANKS'(media_mask);
  assign media_wdata_wide = (BANKS * LLR_W)'(media_wdata);

  // Media side: bank k of a half takes lane (k - base) mod 16
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      logic signed [LOCAL_W-1:0] base;
      base = (1'(h) == media_half) ? media_local : media_local - $signed(LOCAL_W'(GROUP));
      for (int k = 0; k < BANKS; k++) begin
        logic [3:0] lane;
        logic signed [LOCAL_W-1:0] entry;
        lane = 4'(k) - base[3:0];
        entry = base + LOCAL_W'(lane);
        media_addr[h][k] = ADDR_W'(entry >>> 4);
        media_bank_en[h][k] = media_en && media_mask_wide[lane] && (entry >= 0) &&
            (entry < $signed(LOCAL_W'(GROUP)));
        media_bank_wdata[h][k] = media_wdata_wide[lane];
      end
    end
  end

  // Word side: bank k holds row 11*(k - p) mod 16 of the phase
  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      logic [ 3:0] row_low;
      logic [ 4:0] row;
      logic [12:0] entry;
      row_low = 4'(4'(11) * (4'(k) - word_column[3:0]));
      row = {word_phase, row_low};
      entry = 13'(row) * 13'(MEDIA_CIRCS) + 13'(word_column);
      word_addr[k] = ADDR_W'(entry >> 4);
      word_bank_en[k] = word_en && (!word_phase || !row_low[3]);
      word_bank_wdata[k] = word_wdata[(row<5'(LLR_WORD_LANES))?row : 5'(0)];
    end
  end

  // Bank ports
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int k = 0; k < BANKS; k++) begin
        if (media_bank_en[h][k]) begin
          bank_en[h][k]    = 1'b1;
          bank_we[h][k]    = media_we;
          bank_addr[h][k]  = media_addr[h][k];
          bank_wdata[h][k] = media_bank_wdata[h][k];
        end else begin
          bank_en[h][k]    = word_bank_en[k] && (1'(h) == word_half);
          bank_we[h][k]    = word_we;
          bank_addr[h][k]  = word_addr[k];
          bank_wdata[h][k] = word_bank_wdata[k];
        end
      end
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    for (genvar k = 0; k < BANKS; k++) begin : g_bank
      kr_ram_1rw #(
          .WIDTH(LLR_W),
          .DEPTH(DEPTH)
      ) u_bank (
          .clk  (clk),
          .en   (bank_en[h][k]),
          .we   (bank_we[h][k]),
          .addr (bank_addr[h][k]),
          .wdata(bank_wdata[h][k]),
          .rdata(bank_rdata[h][k])
      );
    end
  end

  // Read selection, one cycle behind the access
  logic media_half_q;
  logic signed [LOCAL_W-1:0] media_local_q;
  logic word_half_q;
  logic word_phase_q;
  logic [3:0] word_column_q;

  always_ff @(posedge clk) begin
    if (media_en) begin
      media_half_q  <= media_half;
      media_local_q <= media_local;
    end
    if (word_en) begin
      word_half_q   <= word_half;
      word_phase_q  <= word_phase;
      word_column_q <= word_column[3:0];
    end
  end

  always_comb begin
    for (int i = 0; i < MEDIA_LANES; i++) begin
      logic signed [LOCAL_W-1:0] entry;
      logic half;
      entry = media_local_q + LOCAL_W'(i);
      half  = (entry >= $signed(LOCAL_W'(GROUP))) ? !media_half_q : media_half_q;
      if (entry >= $signed(LOCAL_W'(GROUP))) begin
        entry = entry - $signed(LOCAL_W'(GROUP));
      end
      media_rdata[i] = bank_rdata[half][entry[3:0]];
    end
  end

  always_comb begin
    for (int r = 0; r < LLR_WORD_LANES; r++) begin
      logic [3:0] bank;
      bank = 4'(4'(3 * (r % 16)) + word_column_q);
      word_rdata[r] = '0;
      if ((r < 16) != word_phase_q) begin
        word_rdata[r] = bank_rdata[word_half_q][bank];
      end
    end
  end

endmodule
