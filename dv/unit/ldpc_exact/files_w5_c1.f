-f dv/unit/ldpc_exact/files.f
-GLLR_W=5
-GDEC_CPC=1
