rtl/pkg/kr_pkg.sv
rtl/pkg/kr_code_pkg.sv
-f rtl/common/common.f
-f rtl/det/det.f
rtl/det/kr_det_checker.sv
rtl/det/kr_det_core_checker.sv
rtl/det/kr_det_acs_checker.sv
rtl/det/kr_det_bind.sv
dv/unit/det_exact/tb_det_exact.sv
dv/unit/det_exact/tb_det_exact_llr5.sv
dv/unit/det_exact/tb_det_exact_llr7.sv
dv/unit/det_exact/tb_det_exact_cores6.sv
dv/unit/det_exact/tb_det_exact_cores12.sv
dv/unit/det_exact/tb_det_exact_global.sv
dv/unit/det_exact/tb_det_exact_global6.sv
