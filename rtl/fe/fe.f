rtl/fe/kr_fe_baseline.sv
rtl/fe/kr_fe_agc.sv
rtl/fe/kr_fe_ta.sv
rtl/fe/kr_fe_fir.sv
rtl/fe/kr_fe.sv
