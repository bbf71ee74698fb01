rtl/ilv/kr_ilv_pkg.sv
rtl/ilv/kr_ilv_transpose.sv
rtl/ilv/kr_ilv_fwd.sv
rtl/ilv/kr_ilv_rev.sv
rtl/ilv/kr_ilv_media_map.sv
rtl/ilv/kr_ilv_gdet.sv
rtl/ilv/kr_ilv_slot.sv
rtl/ilv/kr_ilv.sv
