--timescale 1ps/1ps
rtl/pkg/kr_pkg.sv
-f rtl/fe/fe.f
rtl/fe/kr_fe_checker.sv
rtl/fe/kr_fe_bind.sv
-f dv/plant/plant.f
dv/unit/fe/kr_fe_tb.sv
