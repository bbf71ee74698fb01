// Sync-mark framer testbench at LLR_W 7
module kr_sync_tb_llr7;
  kr_sync_tb #(.LLR_W(7)) bench ();
endmodule
