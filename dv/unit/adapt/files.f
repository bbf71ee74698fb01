--timescale 1ps/1ps
rtl/pkg/kr_pkg.sv
rtl/common/kr_ram_1rw.sv
-f rtl/adapt/adapt.f
rtl/adapt/kr_adapt_checker.sv
rtl/adapt/kr_adapt_bind.sv
dv/unit/adapt/kr_adapt_tb.sv
dv/unit/adapt/kr_adapt_tb_taps8.sv
dv/unit/adapt/kr_adapt_tb_taps16.sv
