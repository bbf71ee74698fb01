// Timing recovery testbench for resets in a sector, whose code jump at reset the plant must accept
module kr_tr_tb_reset;
  kr_tr_tb #(.PI_STEP_LIMIT(0)) tb ();
endmodule
