-GLLR_W=5
-GDEC_CPC=1
-f dv/unit/ilv/files.f
