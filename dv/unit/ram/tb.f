dv/unit/ram/tb_kr_ram_1r1w_shape.sv
dv/unit/ram/tb_kr_ram_1r1w.sv
