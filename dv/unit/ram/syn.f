--timescale 1ns/1ps
syn/kr_ram_macro_pkg.sv
syn/kr_ram_macro_1r1w.sv
syn/kr_ram_1r1w.sv
dv/gls/kr_gls_fakeregfile.sv
dv/gls/kr_gls_fakeram.sv
dv/gls/kr_gls_macros.sv
-f dv/unit/ram/tb.f
