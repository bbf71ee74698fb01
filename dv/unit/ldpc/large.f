-GLLR_W=7
-f dv/unit/ldpc/tb_ldpc.f
