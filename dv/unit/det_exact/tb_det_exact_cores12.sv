// Detector bank comparison at LLR_W 6, DET_CORES 12
module tb_det_exact_cores12;
  tb_det_exact #(
      .LLR_W    (6),
      .DET_CORES(12)
  ) bench ();
endmodule
