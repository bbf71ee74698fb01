rtl/hif/kr_hif_reset.sv
rtl/hif/kr_hif_cmd.sv
rtl/hif/kr_hif_cpl.sv
rtl/hif/kr_hif_apb.sv
rtl/hif/kr_hif_bridge.sv
rtl/hif/kr_hif.sv
