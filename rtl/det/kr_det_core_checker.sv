// Assertions for kr_det_core
module kr_det_core_checker
  import kr_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 bank_core_write_en,
    input logic                                 bank_core_write_slot,
    input logic [1:0]                           core_bank_writable,
    input logic                                 bank_core_read_en,
    input logic                                 bank_core_read_slot,
    input logic [2:0]                           bank_core_read_block,
    input logic                                 bank_core_release,
    input logic [1:0][                     3:0] core_bank_blocks_done,
    input logic                                 seg_active_q,
    input logic [2:0]                           read_valid,
    input logic [2:0]                           read_masked,
    input logic [2:0]                           read_slot,
    input logic [2:0][                     9:0] read_position,
    input logic [1:0][                     3:0] slot_blocks,
    input logic                                 tail_active_q,
    input logic                                 seg_slot_q,
    input logic                                 tail_slot_q,
    input logic [2:0]                           table_valid,
    input logic [2:0]                           table_init,
    input logic [2:0]                           table_slot,
    input logic [2:0][TARGET_TAPS*TARGET_W-1:0] table_target,
    input logic [1:0][TARGET_TAPS*TARGET_W-1:0] slot_target
);

  // Assertions sample the reset that the design uses asynchronously
  // verilator lint_off SYNCASYNCNET

  a_write_open_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_core_write_en |-> core_bank_writable[bank_core_write_slot])
  else $error("segment write into a buffer that holds an older segment");

  a_read_finished_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_core_read_en |-> core_bank_blocks_done[bank_core_read_slot] > {1'b0, bank_core_read_block})
  else $error("LLR word read before its block is finished");

  a_release_with_read :
  assert property (@(posedge clk) disable iff (!rst_n) bank_core_release |-> bank_core_read_en)
  else $error("output buffer released without its last read");

  a_tail_other_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_active_q && tail_active_q |-> seg_slot_q != tail_slot_q)
  else $error("segment and tail in the same buffer");

  // A segment runs ahead of its input, so every sample read must find its
  // block already written
  for (genvar r = 0; r < 3; r++) begin : g_read
    logic [3:0] read_block;
    assign read_block = 4'(read_position[r][9:5] + 5'd1);

    a_read_written_block :
    assert property (@(posedge clk) disable iff (!rst_n)
      read_valid[r] && !read_masked[r] |-> read_block < slot_blocks[read_slot[r]])
    else $error("segment buffer read before its block is written");
  end

  // The target register of a recursion holds its slot's target at every load
  for (genvar r = 0; r < 3; r++) begin : g_table
    a_table_target :
    assert property (@(posedge clk) disable iff (!rst_n)
      table_valid[r] && table_init[r] |-> table_target[r] == slot_target[table_slot[r]])
    else $error("branch-metric table loaded with an old target");
  end

  // verilator lint_on SYNCASYNCNET

endmodule
