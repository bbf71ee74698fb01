rtl/ldpc/kr_ldpc_cover_pkg.sv
rtl/ldpc/kr_ldpc_checker.sv
rtl/ldpc/kr_ldpc_bind.sv
