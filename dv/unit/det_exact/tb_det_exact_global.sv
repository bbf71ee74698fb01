// Detector bank comparison at LLR_W 6, 24 cores and 24 lanes
module tb_det_exact_global;
  tb_det_exact #(
      .LLR_W    (6),
      .DET_CORES(24),
      .IO_LANES (24)
  ) bench ();
endmodule
