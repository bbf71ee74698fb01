// Sector sequencer and channel registers.
// Command packets take entries of a 16-deep queue that also holds each
// command's completion until it has been sent in order. Servo gates and the
// sector pulse start the head command with a copy of its zone profile, and a
// gate that cannot start it halts the queue until software restarts it.
module kr_seq #(
    parameter int unsigned FIR_TAPS = 12
) (
    input logic clk,
    input logic rst_n,

    // host interface
    input  logic                     hif_seq_cmd_valid,
    output logic                     hif_seq_cmd_ready,
    input  logic             [127:0] hif_seq_cmd_data,
    input  logic                     hif_seq_cmd_last,
    output logic                     seq_hif_cpl_valid,
    input  logic                     seq_hif_cpl_ready,
    output logic             [127:0] seq_hif_cpl_data,
    output logic                     seq_hif_cpl_last,
    input  logic                     hif_seq_reg_valid,
    output logic                     seq_hif_reg_ready,
    input  kr_pkg::reg_req_t         hif_seq_reg_req,
    output logic                     seq_hif_rsp_valid,
    output kr_pkg::reg_rsp_t         seq_hif_rsp,
    input  logic                     hif_seq_host_reset,
    output logic                     seq_hif_error_event,

    // servo
    input logic read_gate,
    input logic write_gate,
    input logic sector_pulse,

    // write formatter
    output logic                          seq_wrf_hdr_valid,
    input  logic                          seq_wrf_hdr_ready,
    output kr_pkg::wrf_hdr_t              seq_wrf_hdr,
    output logic                          seq_wrf_data_valid,
    input  logic                          seq_wrf_data_ready,
    output logic             [127:0]      seq_wrf_data,
    output logic                          seq_wrf_data_last,
    output logic                          seq_wrf_data_bad,
    input  logic                          wrf_seq_cw_ready,
    output logic                          seq_wrf_start,
    output logic             [ 15:0][2:0] seq_wrf_precomp,
    output logic                          seq_wrf_drop,
    input  logic                          wrf_seq_done,
    input  logic                          wrf_seq_done_short,
    input  logic                          wrf_seq_busy,

    // receive path and scheduler
    input  logic                                       sched_seq_admit,
    input  logic             [     kr_pkg::SLOT_W-1:0] sched_seq_slot,
    output logic                                       seq_rx_start,
    output kr_pkg::rx_cmd_t                            seq_rx_cmd,
    output kr_pkg::profile_t                           seq_rx_profile,
    output logic             [kr_pkg::ZONE_FREQ_W-1:0] seq_rx_freq,
    output logic                                       seq_rx_freq_known,
    input  logic                                       tr_seq_freq_valid,
    input  logic             [kr_pkg::ZONE_FREQ_W-1:0] tr_seq_freq,
    input  logic                                       rx_seq_busy,
    input  logic                                       rx_seq_replay_busy,
    input  logic                                       sched_seq_cpl_valid,
    output logic                                       seq_sched_cpl_ready,
    input  kr_pkg::rd_cpl_t                            sched_seq_cpl,
    output logic                                       seq_sched_data_req,
    output logic             [     kr_pkg::RBUF_W-1:0] seq_sched_data_rbuf,
    input  logic                                       sched_seq_data_valid,
    output logic                                       seq_sched_data_ready,
    input  logic             [                  127:0] sched_seq_data,
    input  logic                                       sched_seq_data_last,
    output logic             [    kr_pkg::EPOCH_W-1:0] seq_sched_epoch,

    // adaptation and statistics registers
    output logic             seq_adapt_reg_valid,
    input  logic             adapt_seq_reg_ready,
    output kr_pkg::reg_req_t seq_adapt_reg_req,
    input  logic             adapt_seq_rsp_valid,
    input  kr_pkg::reg_rsp_t adapt_seq_rsp
);
  import kr_pkg::*;

  // Host reset edge and epoch
  logic                     host_reset_q;
  logic                     host_reset_rise;
  logic     [  EPOCH_W-1:0] epoch_q;
  logic                     cpl_ready_q;

  // Register file
  logic                     restart;
  logic     [         63:0] drive_key;
  profile_t [    ZONES-1:0] profiles;

  // Parser to queue
  logic                     queue_full;
  logic     [CMD_TAG_W-1:0] alloc_tag;
  logic     [  CMD_TAG_W:0] entry_count;
  logic                     alloc_valid;
  logic     [          3:0] alloc_opcode;
  logic     [         15:0] alloc_cmd_id;
  logic     [         47:0] alloc_lba;
  logic     [   ZONE_W-1:0] alloc_zone;
  logic                     alloc_capture;
  logic                     alloc_bad;
  logic                     alloc_packet_end;
  logic                     seed_valid;
  logic     [CMD_TAG_W-1:0] seed_tag;
  logic     [   LFSR_W-1:0] seed_value;
  logic     [CMD_TAG_W-1:0] packet_tag;
  logic                     packet_end;
  logic                     write_verdict;
  logic                     write_good;
  logic                     write_refused;
  logic                     refuse_event;

  // Gates to queue
  logic                     halted;
  logic                     alloc_flush;
  logic                     gate_flush;
  logic                     head_valid;
  logic     [CMD_TAG_W-1:0] head_tag;
  logic     [          3:0] head_opcode;
  logic     [         47:0] head_lba;
  logic     [   LFSR_W-1:0] head_seed;
  logic     [   ZONE_W-1:0] head_zone;
  logic                     head_capture;
  logic                     head_write_good;
  logic                     head_start;
  logic                     head_underrun;
  logic                     drop_quiet;
  logic                     write_done;
  logic     [CMD_TAG_W-1:0] write_done_tag;
  logic                     write_done_short;
  logic                     writing;
  logic                     read_done;

  // Queue to completion sender
  logic                     retire_ready;
  logic     [          3:0] retire_opcode;
  logic     [         15:0] retire_cmd_id;
  logic     [         47:0] retire_lba;
  logic     [          3:0] retire_status;
  logic     [          1:0] retire_global_iters;
  logic     [          3:0] retire_local_iters;
  logic     [          1:0] retire_mark;
  logic     [         15:0] retire_erasures;
  logic     [   RBUF_W-1:0] retire_rbuf;
  logic                     retire_started;
  logic     [  EPOCH_W-1:0] retire_epoch;
  logic                     retire_ack;

  // Events
  logic                     sector_seen;
  logic     [          1:0] gates_ignored;
  logic     [ ERR_BITS-1:0] error_set;
  logic                     flushed_event;
  logic                     epoch_drop_event;

  assign host_reset_rise = hif_seq_host_reset && !host_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_reset_q <= 1'b0;
      epoch_q <= '0;
      cpl_ready_q <= 1'b0;
    end else begin
      host_reset_q <= hif_seq_host_reset;
      cpl_ready_q  <= 1'b1;
      if (host_reset_rise) begin
        epoch_q <= epoch_q + 1'b1;
      end
    end
  end

  assign seq_sched_epoch = epoch_q;

  // Read completions are stored in their entry as soon as they arrive
  assign seq_sched_cpl_ready = cpl_ready_q;
  assign read_done = sched_seq_cpl_valid && cpl_ready_q;

  kr_seq_regs #(
      .FIR_TAPS(FIR_TAPS)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .hif_seq_reg_valid(hif_seq_reg_valid),
      .seq_hif_reg_ready(seq_hif_reg_ready),
      .hif_seq_reg_req(hif_seq_reg_req),
      .seq_hif_rsp_valid(seq_hif_rsp_valid),
      .seq_hif_rsp(seq_hif_rsp),
      .seq_adapt_reg_valid(seq_adapt_reg_valid),
      .adapt_seq_reg_ready(adapt_seq_reg_ready),
      .seq_adapt_reg_req(seq_adapt_reg_req),
      .adapt_seq_rsp_valid(adapt_seq_rsp_valid),
      .adapt_seq_rsp(adapt_seq_rsp),
      .halted(halted),
      .entry_count(entry_count),
      .receiving(rx_seq_busy),
      .writing(writing),
      .replaying(rx_seq_replay_busy),
      .epoch(epoch_q),
      .error_set(error_set),
      .gates_ignored(gates_ignored),
      .flushed_event(flushed_event),
      .epoch_drop_event(epoch_drop_event),
      .sector_event(sector_seen),
      .seq_rx_start(seq_rx_start),
      .seq_rx_replay(seq_rx_cmd.replay),
      .seq_rx_zone(seq_rx_cmd.zone),
      .tr_seq_freq_valid(tr_seq_freq_valid),
      .tr_seq_freq(tr_seq_freq),
      .seq_rx_freq(seq_rx_freq),
      .seq_rx_freq_known(seq_rx_freq_known),
      .restart(restart),
      .drive_key(drive_key),
      .profiles(profiles),
      .seq_hif_error_event(seq_hif_error_event)
  );

  kr_seq_parser u_parser (
      .clk(clk),
      .rst_n(rst_n),
      .hif_seq_cmd_valid(hif_seq_cmd_valid),
      .hif_seq_cmd_ready(hif_seq_cmd_ready),
      .hif_seq_cmd_data(hif_seq_cmd_data),
      .hif_seq_cmd_last(hif_seq_cmd_last),
      .host_reset(hif_seq_host_reset),
      .host_reset_rise(host_reset_rise),
      .drive_key(drive_key),
      .queue_full(queue_full),
      .queue_alloc_tag(alloc_tag),
      .alloc_valid(alloc_valid),
      .alloc_opcode(alloc_opcode),
      .alloc_cmd_id(alloc_cmd_id),
      .alloc_lba(alloc_lba),
      .alloc_zone(alloc_zone),
      .alloc_capture(alloc_capture),
      .alloc_bad(alloc_bad),
      .alloc_packet_end(alloc_packet_end),
      .seed_valid(seed_valid),
      .seed_tag(seed_tag),
      .seed_value(seed_value),
      .packet_tag(packet_tag),
      .packet_end(packet_end),
      .write_verdict(write_verdict),
      .write_good(write_good),
      .write_refused(write_refused),
      .refuse_event(refuse_event),
      .seq_wrf_hdr_valid(seq_wrf_hdr_valid),
      .seq_wrf_hdr_ready(seq_wrf_hdr_ready),
      .seq_wrf_hdr(seq_wrf_hdr),
      .seq_wrf_data_valid(seq_wrf_data_valid),
      .seq_wrf_data_ready(seq_wrf_data_ready),
      .seq_wrf_data(seq_wrf_data),
      .seq_wrf_data_last(seq_wrf_data_last),
      .seq_wrf_data_bad(seq_wrf_data_bad)
  );

  kr_seq_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .queue_full(queue_full),
      .alloc_tag(alloc_tag),
      .entry_count(entry_count),
      .alloc_valid(alloc_valid),
      .alloc_opcode(alloc_opcode),
      .alloc_cmd_id(alloc_cmd_id),
      .alloc_lba(alloc_lba),
      .alloc_zone(alloc_zone),
      .alloc_capture(alloc_capture),
      .alloc_bad(alloc_bad),
      .alloc_packet_end(alloc_packet_end),
      .alloc_flush(alloc_flush),
      .epoch(epoch_q),
      .seed_valid(seed_valid),
      .seed_tag(seed_tag),
      .seed_value(seed_value),
      .packet_tag(packet_tag),
      .packet_end(packet_end),
      .write_verdict(write_verdict),
      .write_good(write_good),
      .write_refused(write_refused),
      .flush_unstarted(gate_flush || host_reset_rise),
      .head_valid(head_valid),
      .head_tag(head_tag),
      .head_opcode(head_opcode),
      .head_lba(head_lba),
      .head_seed(head_seed),
      .head_zone(head_zone),
      .head_capture(head_capture),
      .head_write_good(head_write_good),
      .head_start(head_start),
      .head_underrun(head_underrun),
      .write_done(write_done),
      .write_done_tag(write_done_tag),
      .write_done_short(write_done_short),
      .read_done(read_done),
      .read_done_cpl(sched_seq_cpl),
      .retire_ready(retire_ready),
      .retire_opcode(retire_opcode),
      .retire_cmd_id(retire_cmd_id),
      .retire_lba(retire_lba),
      .retire_status(retire_status),
      .retire_global_iters(retire_global_iters),
      .retire_local_iters(retire_local_iters),
      .retire_mark(retire_mark),
      .retire_erasures(retire_erasures),
      .retire_rbuf(retire_rbuf),
      .retire_started(retire_started),
      .retire_epoch(retire_epoch),
      .retire_ack(retire_ack),
      .seq_wrf_drop(seq_wrf_drop),
      .drop_quiet(drop_quiet)
  );

  kr_seq_gate u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .read_gate(read_gate),
      .write_gate(write_gate),
      .sector_pulse(sector_pulse),
      .restart(restart),
      .refuse_event(refuse_event),
      .halted(halted),
      .alloc_flush(alloc_flush),
      .flush_unstarted(gate_flush),
      .head_valid(head_valid),
      .head_tag(head_tag),
      .head_opcode(head_opcode),
      .head_lba(head_lba),
      .head_seed(head_seed),
      .head_zone(head_zone),
      .head_capture(head_capture),
      .head_write_good(head_write_good),
      .head_start(head_start),
      .head_underrun(head_underrun),
      .profiles(profiles),
      .wrf_seq_cw_ready(wrf_seq_cw_ready),
      .drop_quiet(drop_quiet),
      .seq_wrf_start(seq_wrf_start),
      .seq_wrf_precomp(seq_wrf_precomp),
      .wrf_seq_done(wrf_seq_done),
      .wrf_seq_done_short(wrf_seq_done_short),
      .wrf_seq_busy(wrf_seq_busy),
      .write_done(write_done),
      .write_done_tag(write_done_tag),
      .write_done_short(write_done_short),
      .writing(writing),
      .sched_seq_admit(sched_seq_admit),
      .sched_seq_slot(sched_seq_slot),
      .seq_rx_start(seq_rx_start),
      .seq_rx_cmd(seq_rx_cmd),
      .seq_rx_profile(seq_rx_profile),
      .rx_seq_busy(rx_seq_busy),
      .rx_seq_replay_busy(rx_seq_replay_busy),
      .sector_seen(sector_seen),
      .gates_ignored(gates_ignored),
      .error_set(error_set)
  );

  kr_seq_cpl u_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .host_reset_rise(host_reset_rise),
      .epoch(epoch_q),
      .retire_ready(retire_ready),
      .retire_opcode(retire_opcode),
      .retire_cmd_id(retire_cmd_id),
      .retire_lba(retire_lba),
      .retire_status(retire_status),
      .retire_global_iters(retire_global_iters),
      .retire_local_iters(retire_local_iters),
      .retire_mark(retire_mark),
      .retire_erasures(retire_erasures),
      .retire_rbuf(retire_rbuf),
      .retire_started(retire_started),
      .retire_epoch(retire_epoch),
      .retire_ack(retire_ack),
      .seq_hif_cpl_valid(seq_hif_cpl_valid),
      .seq_hif_cpl_ready(seq_hif_cpl_ready),
      .seq_hif_cpl_data(seq_hif_cpl_data),
      .seq_hif_cpl_last(seq_hif_cpl_last),
      .seq_sched_data_req(seq_sched_data_req),
      .seq_sched_data_rbuf(seq_sched_data_rbuf),
      .sched_seq_data_valid(sched_seq_data_valid),
      .seq_sched_data_ready(seq_sched_data_ready),
      .sched_seq_data(sched_seq_data),
      .sched_seq_data_last(sched_seq_data_last),
      .flushed_event(flushed_event),
      .epoch_drop_event(epoch_drop_event)
  );

endmodule
