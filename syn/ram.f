syn/kr_ram_macro_pkg.sv
syn/kr_ram_macro_1rw.sv
syn/kr_ram_macro_1r1w.sv
syn/kr_ram_1rw.sv
syn/kr_ram_1r1w.sv
