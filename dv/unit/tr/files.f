--timescale 1ps/1ps
rtl/pkg/kr_pkg.sv
-f dv/plant/plant.f
-f rtl/fe/fe.f
rtl/fe/kr_fe_checker.sv
rtl/fe/kr_fe_bind.sv
-f rtl/tr/tr.f
rtl/tr/kr_tr_checker.sv
rtl/tr/kr_tr_bind.sv
rtl/tr/kr_tr_viterbi_stage_checker.sv
rtl/tr/kr_tr_viterbi_checker.sv
rtl/tr/kr_tr_viterbi_bind.sv
dv/unit/tr/kr_tr_tb.sv
dv/unit/tr/kr_tr_tb_reset.sv
