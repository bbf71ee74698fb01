rtl/ldpc/kr_ldpc_checker.sv
rtl/ldpc/kr_ldpc_bind.sv
