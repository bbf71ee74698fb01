--timescale 1ns/1ps
-f rtl/common/common.f
rtl/common/kr_async_fifo_checker.sv
rtl/common/kr_handshake_sync_checker.sv
rtl/common/kr_common_bind.sv
dv/unit/async_fifo/tb_kr_async_fifo.sv
