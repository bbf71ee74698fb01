-GLLR_W=7
-f dv/unit/ilv/files.f
