// Two-port RAM for synthesis, one read and one write port on one clock. Arrays
// above the flop limit are tiled from the kit's register-file macros, in banks
// of depth and slices of width, and smaller ones stay flops. We keep the last
// word read, so read_data holds while read_en is low as in the behavioural
// model. The macro is taken to return the old word when one address is read
// and written in the same cycle. With EARLY_ADDR the addresses come a cycle
// ahead of their enables, and each bank registers its own copy.
module kr_ram_1r1w
  import kr_ram_macro_pkg::*;
#(
    parameter  int unsigned WIDTH      = 32,
    parameter  int unsigned DEPTH      = 64,
    parameter  bit          EARLY_ADDR = 1'b0,
    localparam int unsigned ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              write_en,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_en,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [ADDR_W-1:0] mem_write_addr;
    logic [ADDR_W-1:0] mem_read_addr;

    if (EARLY_ADDR) begin : g_early
      always_ff @(posedge clk) begin
        mem_write_addr <= write_addr;
        mem_read_addr  <= read_addr;
      end
    end else begin : g_direct
      assign mem_write_addr = write_addr;
      assign mem_read_addr  = read_addr;
    end

    always_ff @(posedge clk) begin
      if (write_en) begin
        mem[mem_write_addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_en) begin
        read_data <= mem[mem_read_addr];
      end
    end

  end else begin : g_macros
    localparam int unsigned MACRO = pick_dual(DEPTH, WIDTH);
    localparam int unsigned MACRO_DEPTH = DUAL_DEPTH[MACRO];
    localparam int unsigned MACRO_WIDTH = DUAL_WIDTH[MACRO];
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned BANKS = tiles(DEPTH, MACRO_DEPTH);
    localparam int unsigned SLICES = tiles(WIDTH, MACRO_WIDTH);
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned TILED_W = SLICES * MACRO_WIDTH;

    logic [BANKS-1:0][MACRO_ADDR_W-1:0] macro_write_addr;
    logic [BANKS-1:0][MACRO_ADDR_W-1:0] macro_read_addr;
    logic [BANK_W-1:0] write_bank_in;
    logic [BANK_W-1:0] read_bank_in;
    logic [BANK_W-1:0] write_bank;
    logic [BANK_W-1:0] read_bank;
    logic [TILED_W-1:0] macro_write_data;
    logic [2**BANK_W-1:0][TILED_W-1:0] bank_read_data;

    assign write_bank_in    = (BANKS > 1) ? BANK_W'(write_addr >> MACRO_ADDR_W) : '0;
    assign read_bank_in     = (BANKS > 1) ? BANK_W'(read_addr >> MACRO_ADDR_W) : '0;
    assign macro_write_data = TILED_W'(write_data);

    // Addresses of this cycle's accesses. An early address is loaded only
    // into the copy of its own bank: the copies then differ, so synthesis
    // keeps them apart and each drives the macros of one bank.
    if (EARLY_ADDR) begin : g_early
      always_ff @(posedge clk) begin
        write_bank <= write_bank_in;
        read_bank  <= read_bank_in;
        for (int b = 0; b < int'(BANKS); b++) begin
          if (write_bank_in == BANK_W'(b)) begin
            macro_write_addr[b] <= MACRO_ADDR_W'(write_addr);
          end
          if (read_bank_in == BANK_W'(b)) begin
            macro_read_addr[b] <= MACRO_ADDR_W'(read_addr);
          end
        end
      end
    end else begin : g_direct
      assign write_bank = write_bank_in;
      assign read_bank  = read_bank_in;
      for (genvar b = 0; b < BANKS; b++) begin : g_bank_addr
        assign macro_write_addr[b] = MACRO_ADDR_W'(write_addr);
        assign macro_read_addr[b]  = MACRO_ADDR_W'(read_addr);
      end
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        kr_ram_macro_1r1w #(
            .MACRO(MACRO)
        ) u_macro (
            .clk       (clk),
            .write_en  (write_en && (write_bank == BANK_W'(b))),
            .write_addr(macro_write_addr[b]),
            .write_data(macro_write_data[s*MACRO_WIDTH+:MACRO_WIDTH]),
            .read_en   (read_en && (read_bank == BANK_W'(b))),
            .read_addr (macro_read_addr[b]),
            .read_data (bank_read_data[b][s*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Banks past the depth read as zero, so the select never runs off the end
    for (genvar b = BANKS; b < 2 ** BANK_W; b++) begin : g_unused
      assign bank_read_data[b] = '0;
    end

    // Read word and hold
    logic read_q;
    logic [BANK_W-1:0] read_bank_q;
    logic [WIDTH-1:0] read_word;
    logic [WIDTH-1:0] hold_q;

    always_ff @(posedge clk) begin
      read_q <= read_en;
      if (read_en) begin
        read_bank_q <= read_bank;
      end
      if (read_q) begin
        hold_q <= read_word;
      end
    end

    assign read_word = WIDTH'(bank_read_data[read_bank_q]);
    assign read_data = read_q ? read_word : hold_q;
  end

endmodule
