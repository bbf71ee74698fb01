--timescale 1ns/1ps
rtl/pkg/kr_pkg.sv
rtl/common/kr_ram_1r1w.sv
-f rtl/det/det.f
rtl/det/kr_det_checker.sv
rtl/det/kr_det_core_checker.sv
rtl/det/kr_det_acs_checker.sv
rtl/det/kr_det_bind.sv
dv/unit/det/tb_kr_det.sv
