dv/tb/kr_cover.sv
dv/tb/kr_cover_sched.sv
dv/tb/kr_ilv_map_sva.sv
dv/tb/kr_cover_bind.sv
