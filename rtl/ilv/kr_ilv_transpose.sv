// Double-buffered transposer between media order and LLR words.
// Entry l of a 24-row group sits at address l/32 of bank l%32 in half g%2. The
// media side moves up to MEDIA_LANES consecutive entries per cycle, one per
// bank, and the word side moves the 24 rows of one column in one cycle, again
// one per bank because 195 is 3 modulo 32 and 3 is odd. Bank ports and read
// data are registered, so a read returns its data TRANSPOSE_LATENCY cycles
// after the access and a write lands one cycle after it. A bank's address
// port is steered by media_open and the registered position of the media
// side, not by media_en, which keeps the handshake off the address path.
module kr_ilv_transpose
  import kr_pkg::*;
  import kr_ilv_pkg::*;
#(
    parameter int unsigned LLR_W       = 6,
    parameter int unsigned MEDIA_LANES = GLOBAL_LANES
) (
    input logic clk,
    input logic rst_n,

    // media side, up to MEDIA_LANES consecutive entries
    input  logic                                     media_en,
    input  logic                                     media_we,
    input  logic                                     media_half,
    input  logic        [     HALVES-1:0]            media_open,
    input  logic signed [    LOCAL_W-1:0]            media_local,
    input  logic        [MEDIA_LANES-1:0]            media_mask,
    input  logic        [MEDIA_LANES-1:0][LLR_W-1:0] media_wdata,
    output logic        [MEDIA_LANES-1:0][LLR_W-1:0] media_rdata,

    // word side, one column
    input  logic                                 word_en,
    input  logic                                 word_we,
    input  logic                                 word_half,
    input  logic [        CIRC_W-1:0]            word_column,
    input  logic [LLR_WORD_LANES-1:0][LLR_W-1:0] word_wdata,
    output logic [LLR_WORD_LANES-1:0][LLR_W-1:0] word_rdata
);

  localparam int unsigned BANKS = TRANSPOSE_BANKS;
  localparam int unsigned BANK_W = TRANSPOSE_BANK_W;
  localparam int unsigned GROUP = GROUP_ENTRIES;
  localparam int unsigned DEPTH = TRANSPOSE_DEPTH;
  localparam int unsigned ADDR_W = TRANSPOSE_ADDR_W;
  localparam int unsigned ROW_W = $clog2(LLR_WORD_LANES);
  localparam int unsigned COLUMN_STEP = MEDIA_CIRCS % BANKS;
  localparam int unsigned SELECT_STAGES = TRANSPOSE_LATENCY - 1;

  typedef logic [BANKS-1:0][ADDR_W-1:0] bank_addr_t;

  bank_addr_t media_addr[HALVES];
  logic [HALVES-1:0][BANKS-1:0] media_hit;
  logic [HALVES-1:0][BANKS-1:0] media_bank_en;
  logic [HALVES-1:0][BANKS-1:0][LLR_W-1:0] media_bank_wdata;
  bank_addr_t word_addr;
  logic [BANKS-1:0] word_bank_en;
  logic [BANKS-1:0][LLR_W-1:0] word_bank_wdata;
  logic [HALVES-1:0][BANKS-1:0] bank_en;
  logic [HALVES-1:0][BANKS-1:0] bank_we;
  bank_addr_t bank_addr[HALVES];
  logic [HALVES-1:0][BANKS-1:0][LLR_W-1:0] bank_wdata;
  logic [HALVES-1:0][BANKS-1:0] bank_en_q;
  logic [HALVES-1:0][BANKS-1:0] bank_we_q;
  bank_addr_t bank_addr_q[HALVES];
  logic [HALVES-1:0][BANKS-1:0][LLR_W-1:0] bank_wdata_q;
  logic [HALVES-1:0][BANKS-1:0][LLR_W-1:0] bank_rdata;

  logic [BANKS-1:0] media_mask_wide;
  logic [BANKS-1:0][LLR_W-1:0] media_wdata_wide;

  assign media_mask_wide  = BANKS'(media_mask);
  assign media_wdata_wide = (BANKS * LLR_W)'(media_wdata);

  // Media side: bank k of a half takes lane (k - base) mod 32, at the row of
  // 32 entries that holds base or the one after it. The row is found with an
  // incrementer rather than a full add, which keeps the bank enables short.
  localparam int unsigned ROW_INDEX_W = LOCAL_W - BANK_W;
  localparam int unsigned LAST_ROW = DEPTH - 1;
  localparam int unsigned LAST_ROW_BANKS = GROUP - LAST_ROW * BANKS;

  logic signed [HALVES-1:0][LOCAL_W-1:0] media_base;

  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      media_base[h] = (1'(h) == media_half) ? media_local : media_local - $signed(LOCAL_W'(GROUP));
    end
  end

  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      for (int k = 0; k < BANKS; k++) begin
        logic [BANK_W-1:0] lane;
        logic signed [ROW_INDEX_W-1:0] row;
        lane = BANK_W'(k) - media_base[h][BANK_W-1:0];
        row = $signed(media_base[h][LOCAL_W-1:BANK_W]) +
            $signed(ROW_INDEX_W'(BANK_W'(k) < media_base[h][BANK_W-1:0]));
        media_addr[h][k] = ADDR_W'(row);
        media_hit[h][k] = media_open[h] && media_mask_wide[lane] && (row >= 0) &&
            ((row < $signed(ROW_INDEX_W'(LAST_ROW))) ||
             ((row == $signed(ROW_INDEX_W'(LAST_ROW))) && (k < LAST_ROW_BANKS)));
        media_bank_en[h][k] = media_en && media_hit[h][k];
        media_bank_wdata[h][k] = media_wdata_wide[lane];
      end
    end
  end

  // Word side: the 8 banks whose row would be 24 or more are idle
  always_comb begin
    for (int k = 0; k < BANKS; k++) begin
      logic [ BANK_W-1:0] row;
      logic [ENTRY_W-1:0] entry;
      row = transpose_row(BANK_W'(k), word_column);
      entry = ENTRY_W'(row) * ENTRY_W'(MEDIA_CIRCS) + ENTRY_W'(word_column);
      word_addr[k] = transpose_address(entry);
      word_bank_en[k] = word_en && (row < BANK_W'(LLR_WORD_LANES));
      word_bank_wdata[k] = word_wdata[(row<BANK_W'(LLR_WORD_LANES))?ROW_W'(row) : ROW_W'(0)];
    end
  end

  // Bank ports. Only one side of a transposer writes, so the write data
  // follows that side whichever side holds the bank.
  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      for (int k = 0; k < BANKS; k++) begin
        bank_wdata[h][k] = media_we ? media_bank_wdata[h][k] : word_bank_wdata[k];
        if (media_hit[h][k]) begin
          bank_en[h][k]   = media_bank_en[h][k];
          bank_we[h][k]   = media_we;
          bank_addr[h][k] = media_addr[h][k];
        end else begin
          bank_en[h][k]   = word_bank_en[k] && (1'(h) == word_half);
          bank_we[h][k]   = word_we;
          bank_addr[h][k] = word_addr[k];
        end
      end
    end
  end

  // Both sides go through the same port register, so the order of their
  // accesses to a bank is the order in which they were made.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_en_q <= '0;
    end else begin
      bank_en_q <= bank_en;
    end
  end

  always_ff @(posedge clk) begin
    bank_we_q    <= bank_we;
    bank_addr_q  <= bank_addr;
    bank_wdata_q <= bank_wdata;
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    for (genvar k = 0; k < BANKS; k++) begin : g_bank
      kr_ram_1rw #(
          .WIDTH(LLR_W),
          .DEPTH(DEPTH)
      ) u_bank (
          .clk  (clk),
          .en   (bank_en_q[h][k]),
          .we   (bank_we_q[h][k]),
          .addr (bank_addr_q[h][k]),
          .wdata(bank_wdata_q[h][k]),
          .rdata(bank_rdata[h][k])
      );
    end
  end

  // Read selection, kept beside the access until the bank data arrives
  logic [SELECT_STAGES-1:0] media_read_q;
  logic [SELECT_STAGES-1:0] media_half_q;
  logic [SELECT_STAGES-1:0][LOCAL_W-1:0] media_local_q;
  logic [SELECT_STAGES-1:0] word_read_q;
  logic [SELECT_STAGES-1:0] word_half_q;
  logic [SELECT_STAGES-1:0][BANK_W-1:0] word_column_q;
  logic [MEDIA_LANES-1:0][LLR_W-1:0] media_select;
  logic [LLR_WORD_LANES-1:0][LLR_W-1:0] word_select;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      media_read_q <= '0;
      word_read_q  <= '0;
    end else begin
      media_read_q <= {media_read_q[SELECT_STAGES-2:0], media_en && !media_we};
      word_read_q  <= {word_read_q[SELECT_STAGES-2:0], word_en && !word_we};
    end
  end

  always_ff @(posedge clk) begin
    if (media_en && !media_we) begin
      media_half_q[0]  <= media_half;
      media_local_q[0] <= media_local;
    end
    if (word_en && !word_we) begin
      word_half_q[0]   <= word_half;
      word_column_q[0] <= word_column[BANK_W-1:0];
    end
    for (int stage = 1; stage < SELECT_STAGES; stage++) begin
      if (media_read_q[stage-1]) begin
        media_half_q[stage]  <= media_half_q[stage-1];
        media_local_q[stage] <= media_local_q[stage-1];
      end
      if (word_read_q[stage-1]) begin
        word_half_q[stage]   <= word_half_q[stage-1];
        word_column_q[stage] <= word_column_q[stage-1];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < MEDIA_LANES; i++) begin
      logic signed [LOCAL_W-1:0] entry;
      logic half;
      entry = media_local_q[SELECT_STAGES-1] + LOCAL_W'(i);
      half = (entry >= $signed(LOCAL_W'(GROUP))) ? !media_half_q[SELECT_STAGES-1] :
          media_half_q[SELECT_STAGES-1];
      if (entry >= $signed(LOCAL_W'(GROUP))) begin
        entry = entry - $signed(LOCAL_W'(GROUP));
      end
      media_select[i] = bank_rdata[half][transpose_bank(ENTRY_W'(entry))];
    end
  end

  always_comb begin
    for (int r = 0; r < LLR_WORD_LANES; r++) begin
      logic [BANK_W-1:0] bank;
      bank = BANK_W'(BANK_W'(COLUMN_STEP * r) + word_column_q[SELECT_STAGES-1]);
      word_select[r] = bank_rdata[word_half_q[SELECT_STAGES-1]][bank];
    end
  end

  // Read data
  always_ff @(posedge clk) begin
    if (media_read_q[SELECT_STAGES-1]) begin
      media_rdata <= media_select;
    end
    if (word_read_q[SELECT_STAGES-1]) begin
      word_rdata <= word_select;
    end
  end

endmodule
