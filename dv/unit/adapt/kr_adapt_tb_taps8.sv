// Adaptation unit testbench at FIR_TAPS 8, LLR_W 5
module kr_adapt_tb_taps8;
  kr_adapt_tb #(
      .TAPS (8),
      .LLR_W(5)
  ) bench ();
endmodule
