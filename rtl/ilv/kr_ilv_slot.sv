// Memories of one slot: samples, erasure map and LLR words
module kr_ilv_slot
  import kr_pkg::*;
  import kr_ilv_pkg::*;
#(
    parameter  int unsigned LLR_W      = 6,
    localparam int unsigned LLR_DEPTH  = CODE_CIRCS / 2,
    localparam int unsigned LLR_ADDR_W = $clog2(LLR_DEPTH)
) (
    input logic clk,

    // front-end word w into sample bank w % 4 and map bank w % 2
    input logic                               sample_write_en,
    input logic [SAMPLE_WORD_W-1:0]           sample_write_word,
    input logic [        LANES-1:0][EQ_W-1:0] sample_write_sample,
    input logic [        LANES-1:0]           sample_write_erasure,

    // detector beat m from words 2m and 2m + 1
    input  logic                                sample_read_en,
    input  logic [ SAMPLE_PAIR_W-1:0]           sample_read_pair,
    output logic [DETECTOR_LANES-1:0][EQ_W-1:0] sample_read_sample,
    output logic [DETECTOR_LANES-1:0]           sample_read_erasure,

    // flags of words w and w + 1
    input  logic                      map_read_en,
    input  logic [ SAMPLE_WORD_W-1:0] map_read_word,
    output logic [DETECTOR_LANES-1:0] map_read_flags,

    // LLR banks, bank 2b + parity
    input  logic [LLR_BANKS-1:0]                                llr_en,
    input  logic [LLR_BANKS-1:0]                                llr_we,
    input  logic [LLR_BANKS-1:0][    LLR_ADDR_W-1:0]            llr_addr,
    input  logic [LLR_BANKS-1:0][LLR_WORD_LANES-1:0][LLR_W-1:0] llr_wdata,
    output logic [LLR_BANKS-1:0][LLR_WORD_LANES-1:0][LLR_W-1:0] llr_rdata
);

  localparam int unsigned WORDS = SAMPLE_WORDS;
  localparam int unsigned SAMPLE_BANKS = 4;
  localparam int unsigned SAMPLE_BANK_W = $clog2(SAMPLE_BANKS);
  localparam int unsigned MAP_BANKS = 2;
  localparam int unsigned SAMPLE_DEPTH = (WORDS + SAMPLE_BANKS - 1) / SAMPLE_BANKS;
  localparam int unsigned SAMPLE_ADDR_W = $clog2(SAMPLE_DEPTH);
  localparam int unsigned MAP_DEPTH = (WORDS + 1) / 2;
  localparam int unsigned MAP_ADDR_W = $clog2(MAP_DEPTH);
  localparam int unsigned WORD_W = LANES * (EQ_W + 1);

  typedef struct packed {
    logic [LANES-1:0]                   erasure;
    logic [LANES-1:0][EQ_W-1:0] sample;
  } sample_word_t;

  // Sample banks, the writer wins its bank
  sample_word_t [SAMPLE_BANKS-1:0] bank_rdata;
  logic [SAMPLE_BANKS-1:0] bank_en;
  logic [SAMPLE_BANKS-1:0] bank_we;
  logic [SAMPLE_BANKS-1:0][SAMPLE_ADDR_W-1:0] bank_addr;
  sample_word_t write_word;

  assign write_word = '{erasure: sample_write_erasure, sample : sample_write_sample};

  always_comb begin
    for (int k = 0; k < SAMPLE_BANKS; k++) begin
      if (sample_write_en && (sample_write_word[SAMPLE_BANK_W-1:0] == SAMPLE_BANK_W'(k))) begin
        bank_en[k]   = 1'b1;
        bank_we[k]   = 1'b1;
        bank_addr[k] = SAMPLE_ADDR_W'(sample_write_word >> SAMPLE_BANK_W);
      end else begin
        bank_en[k]   = sample_read_en && (sample_read_pair[0] == 1'(k / 2));
        bank_we[k]   = 1'b0;
        bank_addr[k] = SAMPLE_ADDR_W'(sample_read_pair >> 1);
      end
    end
  end

  for (genvar k = 0; k < SAMPLE_BANKS; k++) begin : g_sample
    kr_ram_1rw #(
        .WIDTH(WORD_W),
        .DEPTH(SAMPLE_DEPTH)
    ) u_bank (
        .clk  (clk),
        .en   (bank_en[k]),
        .we   (bank_we[k]),
        .addr (bank_addr[k]),
        .wdata(write_word),
        .rdata(bank_rdata[k])
    );
  end

  logic read_upper_q;

  always_ff @(posedge clk) begin
    if (sample_read_en) begin
      read_upper_q <= sample_read_pair[0];
    end
  end

  always_comb begin
    sample_word_t low;
    sample_word_t high;
    low = read_upper_q ? bank_rdata[2] : bank_rdata[0];
    high = read_upper_q ? bank_rdata[3] : bank_rdata[1];
    sample_read_sample = {high.sample, low.sample};
    sample_read_erasure = {high.erasure, low.erasure};
  end

  // Erasure map
  logic [MAP_BANKS-1:0][LANES-1:0] map_rdata;
  logic [MAP_BANKS-1:0][MAP_ADDR_W-1:0] map_read_addr;
  logic map_odd_q;

  assign map_read_addr[0] = MAP_ADDR_W'((map_read_word + 1'b1) >> 1);
  assign map_read_addr[1] = MAP_ADDR_W'(map_read_word >> 1);

  for (genvar k = 0; k < MAP_BANKS; k++) begin : g_map
    kr_ram_1r1w #(
        .WIDTH(LANES),
        .DEPTH(MAP_DEPTH)
    ) u_bank (
        .clk       (clk),
        .write_en  (sample_write_en && (sample_write_word[0] == 1'(k))),
        .write_addr(MAP_ADDR_W'(sample_write_word >> 1)),
        .write_data(sample_write_erasure),
        .read_en   (map_read_en),
        .read_addr (map_read_addr[k]),
        .read_data (map_rdata[k])
    );
  end

  always_ff @(posedge clk) begin
    if (map_read_en) begin
      map_odd_q <= map_read_word[0];
    end
  end

  assign map_read_flags = map_odd_q ? {map_rdata[0], map_rdata[1]} : {map_rdata[1], map_rdata[0]};

  // LLR banks
  for (genvar k = 0; k < LLR_BANKS; k++) begin : g_llr
    kr_ram_1rw #(
        .WIDTH(LLR_WORD_LANES * LLR_W),
        .DEPTH(LLR_DEPTH)
    ) u_bank (
        .clk  (clk),
        .en   (llr_en[k]),
        .we   (llr_we[k]),
        .addr (llr_addr[k]),
        .wdata(llr_wdata[k]),
        .rdata(llr_rdata[k])
    );
  end

endmodule
