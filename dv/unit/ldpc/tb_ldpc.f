rtl/pkg/kr_pkg.sv
rtl/pkg/kr_code_pkg.sv
rtl/common/kr_ram_1rw.sv
rtl/common/kr_ram_1r1w.sv
-f rtl/ldpc/ldpc.f
-f rtl/ldpc/ldpc_sva.f
dv/unit/ldpc/tb_ldpc.sv
