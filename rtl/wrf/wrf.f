rtl/wrf/kr_wrf_crc.sv
rtl/wrf/kr_wrf_scramble.sv
rtl/wrf/kr_wrf_fill.sv
rtl/wrf/kr_wrf_encode.sv
rtl/wrf/kr_wrf_media.sv
rtl/wrf/kr_wrf_frame.sv
rtl/wrf/kr_wrf_precomp.sv
rtl/wrf/kr_wrf.sv
