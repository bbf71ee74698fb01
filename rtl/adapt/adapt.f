rtl/adapt/kr_adapt.sv
