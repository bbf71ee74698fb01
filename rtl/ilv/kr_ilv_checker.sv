// Assertions for the interleave buffer
module kr_ilv_checker
  import kr_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          sched_ilv_rx_start,
    input logic [SLOT_W-1:0]             sched_ilv_rx_slot,
    input logic                          ilv_sched_rx_done,
    input logic                          sched_ilv_gdet_start,
    input logic [SLOT_W-1:0]             sched_ilv_gdet_slot,
    input logic                          gdet_owns,
    input logic [SLOT_W-1:0]             gdet_slot,
    input logic [SLOT_W-1:0]             sched_ilv_ldpc_slot,
    input logic                          ldpc_ilv_load_req,
    input logic                          ldpc_ilv_export_valid,
    input logic                          sched_ilv_ldpc_export,
    input logic                          ilv_ldpc_load_valid,
    input logic                          sync_ilv_valid,
    input logic                          sync_ilv_ready,
    input logic [      15:0]             sync_ilv_index,
    input logic [      12:0]             framed_beat,
    input logic [       3:0][SLOT_W-1:0] rx_slot,
    input logic [       2:0]             rx_first,
    input logic [       2:0]             rx_next,
    input logic                          writer_bank_pair,
    input logic                          reader_issue,
    input logic                          reader_same_slot,
    input logic                          writer_en,
    input logic                          reader_bank_pair
);

  // Assertions sample the reset that the design uses asynchronously
  // verilator lint_off SYNCASYNCNET

  logic ldpc_uses;
  logic [SLOTS-1:0] rx_owned;

  // Slots of open receptions
  always_comb begin
    rx_owned = '0;
    for (int e = 0; e < 4; e++) begin
      if ({1'b0, 2'(2'(e) - rx_first[1:0])} < 3'(rx_next - rx_first)) begin
        rx_owned[rx_slot[e]] = 1'b1;
      end
    end
  end

  assign ldpc_uses = ldpc_ilv_load_req || (ldpc_ilv_export_valid && sched_ilv_ldpc_export);

  // One owner per slot
  rx_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_ilv_rx_start |-> !rx_owned[sched_ilv_rx_slot] &&
      !(gdet_owns && (gdet_slot == sched_ilv_rx_slot)) &&
      !(ldpc_uses && (sched_ilv_ldpc_slot == sched_ilv_rx_slot)));

  gdet_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_ilv_gdet_start |-> !rx_owned[sched_ilv_gdet_slot] &&
      !(ldpc_uses && (sched_ilv_ldpc_slot == sched_ilv_gdet_slot)));

  ldpc_not_rx :
  assert property (@(posedge clk) disable iff (!rst_n)
      ldpc_uses |-> !rx_owned[sched_ilv_ldpc_slot] &&
      !(gdet_owns && (gdet_slot == sched_ilv_ldpc_slot)));

  gdet_not_rx :
  assert property (@(posedge clk) disable iff (!rst_n) gdet_owns |-> !rx_owned[gdet_slot]);

  // Framed beats in index order
  framed_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sync_ilv_valid && sync_ilv_ready) |-> (sync_ilv_index == {framed_beat, 3'b000}));

  // The inline reader never shares a bank with the writer
  reader_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reader_issue && reader_same_slot && writer_en) |-> (writer_bank_pair != reader_bank_pair));

  // A load sends exactly its beats
  logic [8:0] load_beats_q;
  logic load_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_beats_q <= '0;
      load_req_q   <= 1'b0;
    end else begin
      load_req_q <= ldpc_ilv_load_req;
      if (ldpc_ilv_load_req && !load_req_q) begin
        load_beats_q <= '0;
      end else if (ilv_ldpc_load_valid) begin
        load_beats_q <= load_beats_q + 9'd1;
      end
    end
  end

  load_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      ilv_ldpc_load_valid |-> (load_beats_q < 9'(CODE_CIRCS)));

  rx_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) ilv_sched_rx_done |-> (rx_owned != '0));

  // verilator lint_on SYNCASYNCNET

endmodule
