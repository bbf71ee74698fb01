+incdir+dv/tests/host
+incdir+dv/tests/write
+incdir+dv/tests/read
+incdir+dv/tests/system
+incdir+dv/tests/adapt
+incdir+dv/tests/mixed
+incdir+dv/tests/errors
-f dv/plant/plant.f
dv/tb/kr_tb.sv
