rtl/ldpc/kr_ldpc_rotate.sv
rtl/ldpc/kr_ldpc_vnu.sv
rtl/ldpc/kr_ldpc_cnu.sv
rtl/ldpc/kr_ldpc_out.sv
rtl/ldpc/kr_ldpc_ctrl.sv
rtl/ldpc/kr_ldpc.sv
