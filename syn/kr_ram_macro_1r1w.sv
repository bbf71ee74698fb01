// One two-port macro of the kit, chosen by its index in kr_ram_macro_pkg
module kr_ram_macro_1r1w
  import kr_ram_macro_pkg::*;
#(
    parameter int unsigned MACRO = 0,
    localparam int unsigned WIDTH = DUAL_WIDTH[MACRO],
    localparam int unsigned ADDR_W = $clog2(DUAL_DEPTH[MACRO])
) (
    input  logic              clk,
    input  logic              write_en,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_en,
    input  logic [ADDR_W-1:0] read_addr,
    output logic [ WIDTH-1:0] read_data
);

  // Full words only
  localparam logic [WIDTH-1:0] WRITE_MASK = '1;

  case (MACRO)
    0: begin : g_32x46
      fakeregfile_32x46 u_macro (
          .wclk     (clk),
          .wen_in   (write_en),
          .waddr_in (write_addr),
          .wdata_in (write_data),
          .wmask_in (WRITE_MASK),
          .rclk     (clk),
          .ren_in   (read_en),
          .raddr_in (read_addr),
          .rdata_out(read_data)
      );
    end
    default:
    begin : g_64x64
      fakeregfile_64x64 u_macro (
          .wclk     (clk),
          .wen_in   (write_en),
          .waddr_in (write_addr),
          .wdata_in (write_data),
          .wmask_in (WRITE_MASK),
          .rclk     (clk),
          .ren_in   (read_en),
          .raddr_in (read_addr),
          .rdata_out(read_data)
      );
    end
  endcase

endmodule
