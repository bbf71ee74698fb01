+incdir+dv/tests/host
+incdir+dv/tests/write
+incdir+dv/tests/read
+incdir+dv/tests/adapt
-f dv/plant/plant.f
dv/tb/kr_tb.sv
