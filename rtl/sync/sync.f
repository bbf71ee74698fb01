rtl/sync/kr_sync_search.sv
rtl/sync/kr_sync_frame.sv
rtl/sync/kr_sync.sv
