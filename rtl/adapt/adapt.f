rtl/adapt/kr_adapt_regs.sv
rtl/adapt/kr_adapt_capture.sv
rtl/adapt/kr_adapt_bin_hits.sv
rtl/adapt/kr_adapt_bin_count.sv
rtl/adapt/kr_adapt_hist.sv
rtl/adapt/kr_adapt_llr_hist.sv
rtl/adapt/kr_adapt_lms_grad.sv
rtl/adapt/kr_adapt_lms.sv
rtl/adapt/kr_adapt.sv
