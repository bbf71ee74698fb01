// Sync-mark framer testbench at LLR_W 5
module kr_sync_tb_llr5;
  kr_sync_tb #(.LLR_W(5)) bench ();
endmodule
