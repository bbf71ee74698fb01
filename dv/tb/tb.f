+incdir+dv/tests/host
+incdir+dv/tests/write
dv/tb/kr_tb.sv
