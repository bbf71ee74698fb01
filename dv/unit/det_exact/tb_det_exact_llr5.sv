// Detector bank comparison at LLR_W 5, DET_CORES 10
module tb_det_exact_llr5;
  tb_det_exact #(
      .LLR_W    (5),
      .DET_CORES(10)
  ) bench ();
endmodule
