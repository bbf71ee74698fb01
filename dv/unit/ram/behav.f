--timescale 1ns/1ps
rtl/common/kr_ram_1r1w.sv
-f dv/unit/ram/tb.f
