rtl/pkg/kr_pkg.sv
rtl/pkg/kr_code_pkg.sv
rtl/common/kr_ram_1rw.sv
rtl/common/kr_crc32.sv
-f rtl/sched/sched.f
rtl/sched/kr_sched_checker.sv
rtl/sched/kr_sched_bind.sv
dv/unit/sched/tb_kr_sched.sv
