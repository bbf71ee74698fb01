-f dv/unit/ldpc_exact/files.f
-GLLR_W=6
-GDEC_CPC=1
