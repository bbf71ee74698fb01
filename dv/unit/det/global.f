-GDET_CORES=24
-GIO_LANES=24
-f dv/unit/det/files.f
