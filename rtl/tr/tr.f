rtl/tr/kr_tr_table_pkg.sv
rtl/tr/kr_tr_phase.sv
rtl/tr/kr_tr_acq.sv
rtl/tr/kr_tr_viterbi_stage.sv
rtl/tr/kr_tr_viterbi.sv
rtl/tr/kr_tr_mm.sv
rtl/tr/kr_tr_loop.sv
rtl/tr/kr_tr.sv
