// Assertions for the sector sequencer
// Only some fields of the bundled ports are checked.
/* verilator lint_off UNUSEDSIGNAL */
module kr_seq_checker (
    input logic clk,
    input logic rst_n,

    input logic                         host_reset_rise,
    input logic                         halted,
    input logic                         alloc_valid,
    input logic                         queue_full,
    input logic [  kr_pkg::CMD_TAG_W:0] entry_count,
    input logic [                 15:0] alloc_cmd_id,
    input logic                         retire_ack,
    input logic [                 15:0] retire_cmd_id,
    input logic                         head_start,
    input logic                         head_underrun,
    input logic [kr_pkg::CMD_TAG_W-1:0] head_tag,

    input logic             hif_seq_reg_valid,
    input logic             seq_hif_reg_ready,
    input logic             seq_hif_rsp_valid,
    input logic             seq_adapt_reg_valid,
    input logic             adapt_seq_reg_ready,
    input kr_pkg::reg_req_t seq_adapt_reg_req,

    input logic         seq_hif_cpl_valid,
    input logic         seq_hif_cpl_ready,
    input logic [127:0] seq_hif_cpl_data,
    input logic         seq_hif_cpl_last,

    input logic                     seq_wrf_hdr_valid,
    input logic                     seq_wrf_hdr_ready,
    input kr_pkg::wrf_hdr_t         seq_wrf_hdr,
    input logic                     seq_wrf_data_valid,
    input logic                     seq_wrf_data_ready,
    input logic             [127:0] seq_wrf_data,
    input logic                     seq_wrf_data_last,
    input logic                     seq_wrf_data_bad,
    input logic                     seq_wrf_start,
    input logic                     wrf_seq_done,
    input logic                     writing,

    input logic                                 seq_rx_start,
    input kr_pkg::rx_cmd_t                      seq_rx_cmd,
    input logic                                 sched_seq_admit,
    input logic            [kr_pkg::SLOT_W-1:0] sched_seq_slot,
    input logic                                 rx_seq_busy,
    input logic                                 rx_seq_replay_busy,
    input logic                                 sched_seq_cpl_valid,
    input logic                                 seq_sched_cpl_ready,
    input kr_pkg::rd_cpl_t                      sched_seq_cpl
);
  import kr_pkg::*;

  localparam int unsigned DEPTH = CMD_QUEUE_DEPTH;

  logic [    DEPTH-1:0] reading_q;
  logic [         15:0] shadow_id_q        [DEPTH];
  logic [CMD_TAG_W-1:0] shadow_head_q;
  logic [CMD_TAG_W-1:0] shadow_tail_q;
  logic                 reg_open_q;
  logic [          3:1] replay_busy_past_q;

  // Shadow of reads in flight and of allocation order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q <= '0;
      shadow_head_q <= '0;
      shadow_tail_q <= '0;
      reg_open_q <= 1'b0;
      replay_busy_past_q <= '0;
    end else begin
      replay_busy_past_q <= {replay_busy_past_q[2:1], rx_seq_replay_busy};
      if (sched_seq_cpl_valid && seq_sched_cpl_ready) begin
        reading_q[sched_seq_cpl.tag] <= 1'b0;
      end
      if (seq_rx_start) begin
        reading_q[seq_rx_cmd.tag] <= 1'b1;
      end
      if (alloc_valid) begin
        shadow_id_q[shadow_tail_q] <= alloc_cmd_id;
        shadow_tail_q <= shadow_tail_q + 1'b1;
      end
      if (retire_ack) begin
        shadow_head_q <= shadow_head_q + 1'b1;
      end
      if (hif_seq_reg_valid && seq_hif_reg_ready) begin
        reg_open_q <= 1'b1;
      end else if (seq_hif_rsp_valid) begin
        reg_open_q <= 1'b0;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking
  // The reset only disables the assertions here, it is not a flop reset.
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Queue
  a_no_alloc_when_full :
  assert property (queue_full |-> !alloc_valid);
  a_count_bound :
  assert property (entry_count <= (CMD_TAG_W + 1)'(DEPTH));
  a_retire_in_order :
  assert property (retire_ack |-> retire_cmd_id == shadow_id_q[shadow_head_q]);
  a_start_or_underrun :
  assert property (!(head_start && head_underrun));

  // One entry per tag: a read tag is not started again before its completion
  a_one_read_per_tag :
  assert property (seq_rx_start |-> !reading_q[seq_rx_cmd.tag]);
  a_read_cpl_known_tag :
  assert property (sched_seq_cpl_valid && seq_sched_cpl_ready |-> reading_q[sched_seq_cpl.tag]);

  // No start while halted
  a_no_read_start_halted :
  assert property (seq_rx_start |-> !$past(halted));
  a_no_write_start_halted :
  assert property (seq_wrf_start |-> !$past(halted));
  a_start_needs_head :
  assert property (head_start |=> seq_rx_start || seq_wrf_start);
  a_write_start_single :
  assert property (seq_wrf_start |-> !$past(writing));
  a_done_only_writing :
  assert property (wrf_seq_done |-> writing);
  a_head_tag_used :
  assert property (seq_rx_start |-> seq_rx_cmd.tag == $past(head_tag));

  // Receiver starts. The busy and admit flags lag a start pulse by one cycle,
  // so a start never follows another in the next cycle.
  a_rx_starts_apart :
  assert property (seq_rx_start |=> !seq_rx_start);
  a_no_start_in_replay :
  assert property (seq_rx_start |-> !rx_seq_replay_busy && !$past(rx_seq_replay_busy));
  // A READ's first word must follow the last replayed word with an empty
  // cycle, so no READ start is judged in the two cycles after the replay ends.
  a_read_after_replay :
  assert property (seq_rx_start && !seq_rx_cmd.replay |->
                   !replay_busy_past_q[2] && !replay_busy_past_q[3]);
  a_replay_start_idle :
  assert property (seq_rx_start && seq_rx_cmd.replay |-> !$past(rx_seq_busy));
  a_start_admitted :
  assert property (seq_rx_start |-> $past(sched_seq_admit));
  a_start_slot :
  assert property (seq_rx_start |-> seq_rx_cmd.slot == $past(sched_seq_slot));

  // Register handshake
  a_one_request :
  assert property (reg_open_q && !seq_hif_rsp_valid |-> !seq_hif_reg_ready);
  a_response_single :
  assert property (seq_hif_rsp_valid |=> !seq_hif_rsp_valid);
  a_response_needs_request :
  assert property (seq_hif_rsp_valid |-> reg_open_q);
  a_adapt_stable :
  assert property (seq_adapt_reg_valid && !adapt_seq_reg_ready |=> seq_adapt_reg_valid && $stable(
      seq_adapt_reg_req
  ));

  // Streams hold while offered
  a_cpl_stable :
  assert property (seq_hif_cpl_valid && !seq_hif_cpl_ready && !host_reset_rise |=>
                   seq_hif_cpl_valid && $stable(
      seq_hif_cpl_data
  ) && $stable(
      seq_hif_cpl_last
  ));
  a_hdr_stable :
  assert property (seq_wrf_hdr_valid && !seq_wrf_hdr_ready |=> seq_wrf_hdr_valid && $stable(
      seq_wrf_hdr
  ));
  a_data_stable :
  assert property (seq_wrf_data_valid && !seq_wrf_data_ready |=> seq_wrf_data_valid && $stable(
      seq_wrf_data
  ) && $stable(
      seq_wrf_data_last
  ) && $stable(
      seq_wrf_data_bad
  ));
  a_bad_is_last :
  assert property (seq_wrf_data_valid && seq_wrf_data_bad |-> seq_wrf_data_last);

endmodule
