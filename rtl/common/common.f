rtl/common/kr_cdc_sync.sv
rtl/common/kr_reset_sync.sv
rtl/common/kr_handshake_sync.sv
rtl/common/kr_async_fifo.sv
rtl/common/kr_ram_1rw.sv
rtl/common/kr_ram_1r1w.sv
rtl/common/kr_clock_gate.sv
rtl/common/kr_crc32.sv
