// Slot accesses of the interleave buffer against the scheduler's slot table
module kr_ilv_owner_checker
  import kr_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic [   SLOTS-1:0][       2:0] slot_owner,
    // receiver
    input logic                            sample_write,
    input logic [  SLOT_W-1:0]             sample_write_slot,
    input logic                            inline_read,
    input logic [  SLOT_W-1:0]             inline_read_slot,
    input logic                            map_read,
    input logic [  SLOT_W-1:0]             map_read_slot,
    input logic                            word_write,
    input logic [  SLOT_W-1:0]             word_write_slot,
    // decoders
    input logic [DECODERS-1:0]             load_read,
    input logic [DECODERS-1:0]             export_write,
    input logic [DECODERS-1:0][SLOT_W-1:0] ldpc_slot,
    input logic [DECODERS-1:0]             sched_ldpc_abort,
    // global pass
    input logic                            pass_sample_read,
    input logic                            pass_word_read,
    input logic [  SLOT_W-1:0]             pass_read_slot,
    input logic                            pass_read_abort,
    input logic                            pass_word_write,
    input logic [  SLOT_W-1:0]             pass_write_slot,
    input logic                            pass_write_abort
);

  localparam logic [2:0] SLOT_RECEIVER = 3'd1;
  localparam logic [2:0] SLOT_DECODER = 3'd3;
  localparam logic [2:0] SLOT_PASS = 3'd4;

  // The buffer's contract lets a decoder touch its slot until the cycle
  // after its sched_ldpc_abort and a pass until the cycle of its own
  // sched_ilv_gdet_abort, while the table frees the slot in the cycle of the
  // abort pulse. The read and write sides of the global path may work for
  // two different passes.
  logic [DECODERS-1:0] abort_seen_q;
  logic receiver_ok;
  logic [DECODERS-1:0] decoder_ok;
  logic [DECODERS-1:0] export_ok;
  logic pass_read_ok;
  logic pass_write_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_seen_q <= '0;
    end else begin
      abort_seen_q <= sched_ldpc_abort;
    end
  end

  assign receiver_ok =
      (!sample_write || (slot_owner[sample_write_slot] == SLOT_RECEIVER)) &&
      (!inline_read || (slot_owner[inline_read_slot] == SLOT_RECEIVER)) &&
      (!map_read || (slot_owner[map_read_slot] == SLOT_RECEIVER)) &&
      (!word_write || (slot_owner[word_write_slot] == SLOT_RECEIVER));
  assign pass_read_ok = !(pass_sample_read || pass_word_read) ||
      (slot_owner[pass_read_slot] == SLOT_PASS) || pass_read_abort;
  assign pass_write_ok = !pass_word_write || (slot_owner[pass_write_slot] == SLOT_PASS) ||
      pass_write_abort;

  always_comb begin
    for (int d = 0; d < int'(DECODERS); d++) begin
      decoder_ok[d] = !load_read[d] || (slot_owner[ldpc_slot[d]] == SLOT_DECODER) ||
          sched_ldpc_abort[d] || abort_seen_q[d];
      export_ok[d] = !export_write[d] || (slot_owner[ldpc_slot[d]] == SLOT_DECODER) ||
          sched_ldpc_abort[d] || abort_seen_q[d];
    end
  end

  // Assertions sample the reset that the design uses asynchronously
  // verilator lint_off SYNCASYNCNET
  a_receiver_owns :
  assert property (@(posedge clk) disable iff (!rst_n) receiver_ok);
  a_decoder_owns :
  assert property (@(posedge clk) disable iff (!rst_n) decoder_ok == '1);
  a_export_owns :
  assert property (@(posedge clk) disable iff (!rst_n) export_ok == '1);
  a_pass_read_owns :
  assert property (@(posedge clk) disable iff (!rst_n) pass_read_ok);
  a_pass_write_owns :
  assert property (@(posedge clk) disable iff (!rst_n) pass_write_ok);
  // verilator lint_on SYNCASYNCNET

endmodule
