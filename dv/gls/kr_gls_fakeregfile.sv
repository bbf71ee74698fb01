// Two-port memory macro for gate-level simulation, one write and one read
// port. A read of the address written in the same cycle returns the old word,
// as the RAM wrapper assumes. An idle read port leaves the output unknown.
module kr_gls_fakeregfile #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in,
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out
);
  logic [WIDTH-1:0] mem[DEPTH];

  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      for (int b = 0; b < WIDTH; b++) begin
        if (wmask_in[b] !== 1'b0) begin
          mem[waddr_in][b] <= (wmask_in[b] === 1'b1) ? wdata_in[b] : 1'bx;
        end
      end
    end else if (wen_in !== 1'b0) begin
      for (int i = 0; i < DEPTH; i++) begin
        mem[i] <= 'x;
      end
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end
endmodule
