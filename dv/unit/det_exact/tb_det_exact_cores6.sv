// Detector bank comparison at LLR_W 6, DET_CORES 6
module tb_det_exact_cores6;
  tb_det_exact #(
      .LLR_W    (6),
      .DET_CORES(6)
  ) bench ();
endmodule
