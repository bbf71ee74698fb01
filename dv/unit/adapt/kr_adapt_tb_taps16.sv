// Adaptation unit testbench at FIR_TAPS 16, LLR_W 7
module kr_adapt_tb_taps16;
  kr_adapt_tb #(
      .TAPS (16),
      .LLR_W(7)
  ) bench ();
endmodule
