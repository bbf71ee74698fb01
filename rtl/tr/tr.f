rtl/tr/kr_tr.sv
