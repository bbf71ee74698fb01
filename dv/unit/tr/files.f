--timescale 1ps/1ps
rtl/pkg/kr_pkg.sv
-f dv/plant/plant.f
-f rtl/tr/tr.f
rtl/tr/kr_tr_checker.sv
rtl/tr/kr_tr_bind.sv
dv/unit/tr/kr_tr_tb.sv
