// Assertions for the sync-mark detector and framer
module kr_sync_checker #(
    parameter int unsigned LLR_W = 6
) (
    input logic clk,
    input logic rst_n,

    input logic                                           seq_rx_start,
    input logic                                           idet_sync_valid,
    input logic                                           idet_sync_ready,
    input logic          [2*kr_pkg::LANES-1:0][LLR_W-1:0] idet_sync_llr,
    input logic          [2*kr_pkg::LANES-1:0]            idet_sync_hard,
    input logic                                           sync_ilv_valid,
    input logic                                           sync_ilv_ready,
    input logic          [  kr_pkg::LANES-1:0][LLR_W-1:0] sync_ilv_llr,
    input logic          [               15:0]            sync_ilv_index,
    input logic                                           sync_sched_done,
    input kr_pkg::mark_e                                  sync_sched_mark,

    input logic beat_first,
    input logic plan_valid,
    input logic read_last,
    input logic fetch_left_zero,
    input logic fetch_busy,
    input logic queue_overrun
);

  localparam logic [15:0] LAST_INDEX = 16'(kr_pkg::MEDIA_BITS - kr_pkg::LANES);

  // Assertions sample the reset that the design uses asynchronously
  // verilator lint_off SYNCASYNCNET

  logic in_take;
  logic out_take;
  logic [15:0] index_expected_q;
  logic [1:0] undecided_q;
  logic [1:0] framed_q;
  logic [1:0] starts_q;

  assign in_take  = idet_sync_valid && idet_sync_ready;
  assign out_take = sync_ilv_valid && sync_ilv_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_expected_q <= '0;
      undecided_q      <= '0;
      framed_q         <= '0;
      starts_q         <= '0;
    end else begin
      if (seq_rx_start && !(in_take && beat_first) && starts_q != 2'd3) begin
        starts_q <= starts_q + 2'd1;
      end else if (!seq_rx_start && in_take && beat_first) begin
        starts_q <= starts_q - 2'd1;
      end
      if (out_take) begin
        index_expected_q <= (sync_ilv_index == LAST_INDEX) ? '0 : sync_ilv_index + 16'd8;
      end
      undecided_q <= undecided_q + 2'(in_take && beat_first) - 2'(sync_sched_done);
      framed_q <= framed_q + 2'(sync_sched_done && sync_sched_mark != kr_pkg::MARK_NONE)
          - 2'(out_take && sync_ilv_index == LAST_INDEX);
    end
  end

  // Ports. The reset check starts at the second edge of a reset, as at power-up
  // the first edge may still see a flop that had no reset edge in simulation.
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !idet_sync_ready)
  else $error("input ready while in reset");

  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {idet_sync_ready, sync_ilv_valid, sync_sched_done, sync_sched_mark}
  ))
  else $error("sync control output unknown");

  a_input_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    idet_sync_valid && !idet_sync_ready |=> idet_sync_valid && $stable(
      {idet_sync_llr, idet_sync_hard}
  ))
  else $error("input beat changed while stalled");

  a_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    sync_ilv_valid && !sync_ilv_ready |=> sync_ilv_valid && $stable(
      {sync_ilv_llr, sync_ilv_index}
  ))
  else $error("output beat changed while stalled");

  // Output order
  a_index_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_take |-> sync_ilv_index == index_expected_q)
  else $error("output index %0d, expected %0d", sync_ilv_index, index_expected_q);

  a_beat_framed :
  assert property (@(posedge clk) disable iff (!rst_n) out_take |-> framed_q != '0)
  else $error("output beat without a framed sector");

  a_framed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) framed_q <= 2'd2)
  else $error("more than two framed sectors waiting for output");

  // One decision per sector
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) sync_sched_done |-> undecided_q == 2'd1)
  else $error("framing decided with no undecided sector");

  a_done_before_next :
  assert property (@(posedge clk) disable iff (!rst_n) in_take && beat_first |-> undecided_q == '0)
  else $error("sector started before the previous one was decided");

  a_start_before_sector :
  assert property (@(posedge clk) disable iff (!rst_n) in_take && beat_first |-> starts_q != '0)
  else $error("sector accepted before its start");

  // Reader
  a_plan_free :
  assert property (@(posedge clk) disable iff (!rst_n) sync_sched_done |-> !plan_valid)
  else $error("framing decided while the previous decision still waits");

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_overrun)
  else $error("word queue count out of range");

  a_read_complete :
  assert property (@(posedge clk) disable iff (!rst_n) read_last |-> fetch_left_zero && !fetch_busy)
  else $error("last beat sent with data words still to fetch");

endmodule
