// Memories of one slot: samples, erasure map and LLR words
module kr_ilv_slot
  import kr_pkg::*;
  import kr_ilv_pkg::*;
#(
    parameter int unsigned LLR_W = 6
) (
    input logic clk,
    input logic rst_n,

    // front-end word w into sample bank w % 4 and map bank w % 2
    input logic                               sample_write_en,
    input logic [SAMPLE_WORD_W-1:0]           sample_write_word,
    input logic [        LANES-1:0][EQ_W-1:0] sample_write_sample,
    input logic [        LANES-1:0]           sample_write_erasure,

    // inline beat m from words 2m and 2m + 1
    input  logic                                sample_read_en,
    input  logic [ SAMPLE_PAIR_W-1:0]           sample_read_pair,
    output logic [DETECTOR_LANES-1:0][EQ_W-1:0] sample_read_sample,
    output logic [DETECTOR_LANES-1:0]           sample_read_erasure,

    // global beat of words w to w + 2
    input  logic                               wide_read_en,
    input  logic [SAMPLE_WORD_W-1:0]           wide_read_word,
    output logic [ GLOBAL_LANES-1:0][EQ_W-1:0] wide_read_sample,
    output logic [ GLOBAL_LANES-1:0]           wide_read_erasure,

    // erasure map, word w at address w / 2 of bank w % 2, each address
    // given the cycle before the enable
    input  logic                                 map_read_en,
    input  logic [MAP_BANKS-1:0][MAP_ADDR_W-1:0] map_read_addr_early,
    output logic [MAP_BANKS-1:0][     LANES-1:0] map_read_data,

    // LLR banks, bank 2b + parity
    input  logic [LLR_BANKS-1:0]                                llr_en,
    input  logic [LLR_BANKS-1:0]                                llr_we,
    input  logic [LLR_BANKS-1:0][    LLR_ADDR_W-1:0]            llr_addr,
    input  logic [LLR_BANKS-1:0][LLR_WORD_LANES-1:0][LLR_W-1:0] llr_wdata,
    output logic [LLR_BANKS-1:0][LLR_WORD_LANES-1:0][LLR_W-1:0] llr_rdata
);

  localparam int unsigned WORD_W = LANES * (EQ_W + 1);

  typedef struct packed {
    logic [LANES-1:0]                   erasure;
    logic [LANES-1:0][EQ_W-1:0] sample;
  } sample_word_t;

  sample_word_t [SAMPLE_BANKS-1:0] bank_rdata;
  logic [SAMPLE_BANKS-1:0] bank_en;
  logic [SAMPLE_BANKS-1:0] bank_we;
  logic [SAMPLE_BANKS-1:0][SAMPLE_ADDR_W-1:0] bank_addr;
  logic [SAMPLE_BANKS-1:0] wide_en;
  logic [SAMPLE_BANKS-1:0][SAMPLE_ADDR_W-1:0] wide_addr;
  sample_word_t write_word;
  logic read_upper_q;

  // Sample banks, the writer wins its bank
  always_comb begin
    for (int k = 0; k < SAMPLE_BANKS; k++) begin
      bank_we[k] = sample_write_en && (sample_bank(sample_write_word) == SAMPLE_BANK_W'(k));
      if (bank_we[k]) begin
        bank_en[k]   = 1'b1;
        bank_addr[k] = sample_address(sample_write_word);
      end else if (sample_read_en) begin
        bank_en[k]   = (sample_read_pair[0] == 1'(k / 2));
        bank_addr[k] = SAMPLE_ADDR_W'(sample_read_pair >> 1);
      end else begin
        bank_en[k]   = wide_en[k];
        bank_addr[k] = wide_addr[k];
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

  assign write_word = '{erasure: sample_write_erasure, sample : sample_write_sample};

  // Inline read data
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

  // Global reads touch three banks. Bank k holds word w + ((k - w) mod 4),
  // one row further down when k is below w mod 4, and the bank just before w
  // is idle. Past the record's end the bank stays idle too.
  logic [SAMPLE_ADDR_W-1:0] wide_base;
  logic [SAMPLE_BANK_W-1:0] wide_first;
  logic [SAMPLE_BANK_W-1:0] wide_first_q;

  assign wide_base  = sample_address(wide_read_word);
  assign wide_first = sample_bank(wide_read_word);

  always_comb begin
    for (int k = 0; k < SAMPLE_BANKS; k++) begin
      wide_addr[k] = wide_base + SAMPLE_ADDR_W'(SAMPLE_BANK_W'(k) < wide_first);
      wide_en[k] = wide_read_en && (SAMPLE_BANK_W'(k) != SAMPLE_BANK_W'(wide_first - 1'b1)) &&
          (wide_addr[k] < SAMPLE_ADDR_W'(SAMPLE_DEPTH));
    end
  end

  always_ff @(posedge clk) begin
    if (wide_read_en) begin
      wide_first_q <= wide_first;
    end
  end

  always_comb begin
    for (int j = 0; j < GLOBAL_WORDS; j++) begin
      sample_word_t word;
      word = bank_rdata[SAMPLE_BANK_W'(wide_first_q+SAMPLE_BANK_W'(j))];
      wide_read_sample[LANES*j+:LANES] = word.sample;
      wide_read_erasure[LANES*j+:LANES] = word.erasure;
    end
  end

  // Erasure map. Its RAMs register each address a cycle ahead of the access,
  // one copy per macro bank. A map word is written two cycles after its
  // samples, so that its address comes from a register.
  logic [MAP_BANKS-1:0] map_write_en_s1_q;
  logic [MAP_BANKS-1:0] map_write_en_s2_q;
  logic [SAMPLE_WORD_W-1:0] map_write_word_s1_q;
  logic [LANES-1:0] map_write_flags_s1_q;
  logic [LANES-1:0] map_write_flags_s2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_write_en_s1_q <= '0;
      map_write_en_s2_q <= '0;
    end else begin
      for (int k = 0; k < MAP_BANKS; k++) begin
        map_write_en_s1_q[k] <= sample_write_en && (sample_write_word[0] == 1'(k));
      end
      map_write_en_s2_q <= map_write_en_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sample_write_en) begin
      map_write_word_s1_q  <= sample_write_word;
      map_write_flags_s1_q <= sample_write_erasure;
    end
    if (map_write_en_s1_q != '0) begin
      map_write_flags_s2_q <= map_write_flags_s1_q;
    end
  end

  for (genvar k = 0; k < MAP_BANKS; k++) begin : g_map
    kr_ram_1r1w #(
        .WIDTH     (LANES),
        .DEPTH     (MAP_DEPTH),
        .EARLY_ADDR(1'b1)
    ) u_bank (
        .clk       (clk),
        .write_en  (map_write_en_s2_q[k]),
        .write_addr(MAP_ADDR_W'(map_write_word_s1_q >> 1)),
        .write_data(map_write_flags_s2_q),
        .read_en   (map_read_en),
        .read_addr (map_read_addr_early[k]),
        .read_data (map_read_data[k])
    );
  end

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
