// Single-port RAM for synthesis, read data one cycle after the access. Arrays
// above the flop limit are tiled from the kit's single-port macros, in banks
// of depth and slices of width, and smaller ones stay flops. The macro drives
// its output on every access, so we keep the last word read to leave rdata
// unchanged across writes and idle cycles, as the behavioural model does.
module kr_ram_1rw
  import kr_ram_macro_pkg::*;
#(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  if (WIDTH * DEPTH <= FLOP_LIMIT_BITS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end else begin : g_macros
    localparam int unsigned MACRO = pick_single(DEPTH, WIDTH);
    localparam int unsigned MACRO_DEPTH = SINGLE_DEPTH[MACRO];
    localparam int unsigned MACRO_WIDTH = SINGLE_WIDTH[MACRO];
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned BANKS = tiles(DEPTH, MACRO_DEPTH);
    localparam int unsigned SLICES = tiles(WIDTH, MACRO_WIDTH);
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned TILED_W = SLICES * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [BANK_W-1:0] bank;
    logic [TILED_W-1:0] macro_wdata;
    logic [2**BANK_W-1:0][TILED_W-1:0] bank_rdata;

    assign macro_addr  = MACRO_ADDR_W'(addr);
    assign bank        = (BANKS > 1) ? BANK_W'(addr >> MACRO_ADDR_W) : '0;
    assign macro_wdata = TILED_W'(wdata);

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        kr_ram_macro_1rw #(
            .MACRO(MACRO)
        ) u_macro (
            .clk  (clk),
            .en   (en && (bank == BANK_W'(b))),
            .we   (we),
            .addr (macro_addr),
            .wdata(macro_wdata[s*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata(bank_rdata[b][s*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Banks past the depth read as zero, so the select never runs off the end
    for (genvar b = BANKS; b < 2 ** BANK_W; b++) begin : g_unused
      assign bank_rdata[b] = '0;
    end

    // Read word and hold
    logic read_q;
    logic [BANK_W-1:0] bank_q;
    logic [WIDTH-1:0] read_word;
    logic [WIDTH-1:0] hold_q;

    always_ff @(posedge clk) begin
      read_q <= en && !we;
      if (en && !we) begin
        bank_q <= bank;
      end
      if (read_q) begin
        hold_q <= read_word;
      end
    end

    assign read_word = WIDTH'(bank_rdata[bank_q]);
    assign rdata = read_q ? read_word : hold_q;
  end

endmodule
