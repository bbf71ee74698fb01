--timescale 1ps/1ps
rtl/pkg/kr_pkg.sv
rtl/pkg/kr_code_pkg.sv
rtl/common/kr_ram_1r1w.sv
-f rtl/sync/sync.f
rtl/sync/kr_sync_checker.sv
rtl/sync/kr_sync_bind.sv
dv/unit/sync/kr_sync_tb.sv
dv/unit/sync/kr_sync_tb_llr5.sv
dv/unit/sync/kr_sync_tb_llr7.sv
