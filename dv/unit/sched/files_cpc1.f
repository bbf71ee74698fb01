-f dv/unit/sched/files.f
-GDEC_CPC=1
