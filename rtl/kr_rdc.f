rtl/pkg/kr_pkg.sv
rtl/pkg/kr_code_pkg.sv
-f rtl/common/common.f
-f rtl/hif/hif.f
-f rtl/seq/seq.f
-f rtl/wrf/wrf.f
-f rtl/fe/fe.f
-f rtl/tr/tr.f
-f rtl/det/det.f
-f rtl/sync/sync.f
-f rtl/ilv/ilv.f
-f rtl/ldpc/ldpc.f
-f rtl/sched/sched.f
-f rtl/adapt/adapt.f
rtl/top/kr_rdc.sv
