-GLLR_W=5
-GDET_CORES=6
-f dv/unit/det/files.f
