--timescale 1ns/1ps
rtl/pkg/kr_pkg.sv
-f rtl/common/common.f
-f rtl/hif/hif.f
rtl/common/kr_async_fifo_checker.sv
rtl/common/kr_handshake_sync_checker.sv
rtl/common/kr_common_bind.sv
rtl/hif/kr_hif_checker.sv
rtl/hif/kr_hif_reset_checker.sv
rtl/hif/kr_hif_bind.sv
dv/unit/hif/tb_kr_hif.sv
