-f dv/unit/ldpc_exact/files.f
-GLLR_W=7
-GDEC_CPC=2
