--timescale 1ps/1ps
rtl/pkg/kr_pkg.sv
rtl/pkg/kr_code_pkg.sv
rtl/common/kr_ram_1rw.sv
rtl/common/kr_ram_1r1w.sv
-f rtl/ilv/ilv.f
dv/unit/ilv/tb_kr_ilv.sv
rtl/ilv/kr_ilv_checker.sv
rtl/ilv/kr_ilv_bind.sv
