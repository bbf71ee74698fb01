// Encoder assertions, bound into kr_wrf_encode
module kr_wrf_encode_checker #(
    parameter int unsigned ADDR_W = 7
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   reading,
    input logic [     ADDR_W-1:0] pair,
    input logic [            7:0] pair_low,
    input logic [2**ADDR_W/8-1:0] pair_high
);

  default disable iff (!rst_n);

  // The edge lookup follows the binary pair count through its one-hot copy
  pair_one_hot :
  assert property (@(posedge clk) reading |->
      pair_low == 8'(1) << pair[2:0] && pair_high == (2 ** ADDR_W / 8)'(1) << (pair >> 3))
  else $error("one-hot pair count differs from the binary count");

endmodule
