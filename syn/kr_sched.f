rtl/pkg/kr_pkg.sv
rtl/pkg/kr_code_pkg.sv
rtl/common/kr_ram_1rw.sv
rtl/common/kr_crc32.sv
-f rtl/sched/sched.f
