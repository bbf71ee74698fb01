rtl/pkg/kr_pkg.sv
rtl/pkg/kr_code_pkg.sv
-f rtl/common/common.f
-f rtl/wrf/wrf.f
rtl/wrf/kr_wrf_checker.sv
rtl/wrf/kr_wrf_encode_checker.sv
rtl/wrf/kr_wrf_bind.sv
dv/unit/wrf/kr_wrf_tb.sv
