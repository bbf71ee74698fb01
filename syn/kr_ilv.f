rtl/pkg/kr_pkg.sv
rtl/pkg/kr_code_pkg.sv
-f rtl/common/common.f
-f rtl/ilv/ilv.f
