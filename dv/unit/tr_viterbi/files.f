--timescale 1ps/1ps
rtl/pkg/kr_pkg.sv
rtl/tr/kr_tr_viterbi_stage.sv
rtl/tr/kr_tr_viterbi.sv
rtl/tr/kr_tr_viterbi_stage_checker.sv
rtl/tr/kr_tr_viterbi_checker.sv
rtl/tr/kr_tr_viterbi_bind.sv
dv/unit/tr_viterbi/kr_tr_viterbi_tb.sv
