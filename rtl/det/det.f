rtl/det/kr_det_bm.sv
rtl/det/kr_det_acs.sv
rtl/det/kr_det_llr.sv
rtl/det/kr_det_core.sv
rtl/det/kr_det.sv
