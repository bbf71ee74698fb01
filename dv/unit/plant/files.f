--timescale 1ps/1ps
rtl/pkg/kr_pkg.sv
-f dv/plant/plant.f
dv/unit/plant/kr_plant_tb.sv
