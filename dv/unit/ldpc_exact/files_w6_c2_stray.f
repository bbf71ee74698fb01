rtl/pkg/kr_pkg.sv
rtl/pkg/kr_code_pkg.sv
-f rtl/common/common.f
-f rtl/ldpc/ldpc.f
dv/unit/ldpc_exact/tb_ldpc_exact.sv
-GLLR_W=6
-GDEC_CPC=2
