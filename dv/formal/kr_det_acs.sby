# method: unbounded (induction step and base case)
[options]
mode bmc
depth 2

[engines]
abc bmc3

[script]
read_slang kr_pkg.sv kr_det_acs.sv kr_det_acs_proof.sv --top kr_det_acs_proof -G LLR_W=7 -G BACKWARD=0
prep -top kr_det_acs_proof

[files]
../../rtl/pkg/kr_pkg.sv
../../rtl/det/kr_det_acs.sv
kr_det_acs_proof.sv
