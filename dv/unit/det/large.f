-GLLR_W=7
-GDET_CORES=12
-f dv/unit/det/files.f
