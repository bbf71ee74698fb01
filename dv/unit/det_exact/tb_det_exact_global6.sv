// Detector bank comparison at LLR_W 6, 6 cores and 24 lanes
module tb_det_exact_global6;
  tb_det_exact #(
      .LLR_W    (6),
      .DET_CORES(6),
      .IO_LANES (24)
  ) bench ();
endmodule
