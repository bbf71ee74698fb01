// Two-port RAM, one read and one write port on one clock
//
// With EARLY_ADDR set, each address is presented one cycle ahead of its
// enable and the RAM registers it. A RAM that synthesis builds from several
// macro banks then holds one copy of the address per bank, so no address
// flop drives the pins of every macro.
module kr_ram_1r1w #(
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

  logic [WIDTH-1:0] mem[DEPTH];
  logic [ADDR_W-1:0] mem_write_addr;
  logic [ADDR_W-1:0] mem_read_addr;

  // Addresses of this cycle's accesses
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

  // A read of the address being written returns the old word
  always_ff @(posedge clk) begin
    if (read_en) begin
      read_data <= mem[mem_read_addr];
    end
  end

endmodule
