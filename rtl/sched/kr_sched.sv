// Iteration scheduler and output. Job records follow every admitted read
// through reception and its global iterations, granting the two decoders and
// the global bank in deadline order, and six result buffers take converged
// sectors from either decoder through the descrambler, the CRC and tag check
// and out to the sequencer.
module kr_sched
  import kr_pkg::*;
#(
    // LLR width belongs to the boundary shared with the other units
    // verilator lint_off UNUSEDPARAM
    parameter int unsigned LLR_W   = 6,
    // verilator lint_on UNUSEDPARAM
    parameter int unsigned DEC_CPC = 2
) (
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      sector_pulse,
    // sequencer
    output logic                                                      sched_seq_admit,
    output logic     [       SLOT_W-1:0]                              sched_seq_slot,
    input  logic                                                      seq_rx_start,
    input  rx_cmd_t                                                   seq_rx_cmd,
    input  profile_t                                                  seq_rx_profile,
    output logic                                                      rx_seq_busy,
    output logic                                                      sched_seq_cpl_valid,
    input  logic                                                      seq_sched_cpl_ready,
    output rd_cpl_t                                                   sched_seq_cpl,
    input  logic                                                      seq_sched_data_req,
    input  logic     [       RBUF_W-1:0]                              seq_sched_data_rbuf,
    output logic                                                      sched_seq_data_valid,
    input  logic                                                      seq_sched_data_ready,
    output logic     [       AXIS_W-1:0]                              sched_seq_data,
    output logic                                                      sched_seq_data_last,
    // Old-epoch data is drained by the sequencer like any other
    // verilator lint_off UNUSEDSIGNAL
    input  logic     [      EPOCH_W-1:0]                              seq_sched_epoch,
    // verilator lint_on UNUSEDSIGNAL
    // front end
    input  logic                                                      fe_eq_valid,
    input  logic                                                      fe_eq_first,
    input  logic     [        LANES-1:0]                              fe_eq_erasure,
    // receive path
    input  logic                                                      sync_sched_done,
    input  mark_e                                                     sync_sched_mark,
    input  logic                                                      ilv_sched_rx_done,
    input  logic                                                      ilv_sched_gdet_ready,
    input  logic     [GLOBAL_PASSES-1:0]                              ilv_sched_gdet_done,
    output logic                                                      sched_ilv_rx_start,
    output logic     [       SLOT_W-1:0]                              sched_ilv_rx_slot,
    output logic                                                      sched_ilv_gdet_start,
    output logic     [       SLOT_W-1:0]                              sched_ilv_gdet_slot,
    output logic     [GLOBAL_PASSES-1:0]                              sched_ilv_gdet_abort,
    output logic     [     DECODERS-1:0][  SLOT_W-1:0]                sched_ilv_ldpc_slot,
    output logic     [     DECODERS-1:0]                              sched_ilv_ldpc_export,
    output logic     [  TARGET_TAPS-1:0][TARGET_W-1:0]                sched_gdet_target,
    output logic     [              7:0]                              sched_gdet_llr_scale,
    // decoders
    output logic     [     DECODERS-1:0]                              sched_ldpc_start,
    output logic     [     DECODERS-1:0][         2:0]                sched_ldpc_local_iters,
    output logic     [     DECODERS-1:0]                              sched_ldpc_abort,
    input  logic     [     DECODERS-1:0]                              ldpc_sched_busy,
    input  logic     [     DECODERS-1:0]                              ldpc_ilv_load_req,
    input  logic     [     DECODERS-1:0]                              ldpc_sched_done,
    input  logic     [     DECODERS-1:0]                              ldpc_sched_converged,
    input  logic     [     DECODERS-1:0][         2:0]                ldpc_sched_iters,
    input  logic     [     DECODERS-1:0]                              ldpc_sched_hd_valid,
    input  logic     [     DECODERS-1:0][         7:0]                ldpc_sched_hd_circ,
    input  logic     [     DECODERS-1:0][ DEC_CPC-1:0][CIRC_BITS-1:0] ldpc_sched_hd,
    output logic     [     DECODERS-1:0]                              sched_ldpc_hd_ready
);

  localparam int unsigned JOBS = 8;
  localparam int unsigned JOB_W = $clog2(JOBS);

  // The slot goes to the interleave buffer in the cycle of the start
  assign sched_ilv_rx_start = seq_rx_start;
  assign sched_ilv_rx_slot  = seq_rx_cmd.slot;

  // The sector pulse comes from the port with most of a cycle spent outside,
  // so the job records take it a cycle later. A read start follows its gate
  // by at least two cycles and the gate follows the pulse, so an abort still
  // frees its slot before any read that the pulse precedes.
  logic sector_pulse_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sector_pulse_q <= 1'b0;
    end else begin
      sector_pulse_q <= sector_pulse;
    end
  end

  logic [DECODERS-1:0] dec_live;
  logic [DECODERS-1:0][JOB_W-1:0] dec_job;
  logic [DECODERS-1:0][LFSR_W-1:0] dec_seed;
  logic [DECODERS-1:0][TAG_W-1:0] dec_tag;
  logic [DECODERS-1:0][RBUF_W-1:0] bind_rbuf;
  logic [$clog2(RESULT_BUFFERS+1)-1:0] free_count;
  logic check_done;
  logic [JOB_W-1:0] check_job;
  status_e check_status;
  logic cpl_take;
  logic cpl_has_rbuf;
  logic cpl_ok;
  logic [RBUF_W-1:0] cpl_rbuf;

  kr_sched_jobs #(
      .JOBS(JOBS)
  ) u_jobs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sector_pulse          (sector_pulse_q),
      .sched_seq_admit       (sched_seq_admit),
      .sched_seq_slot        (sched_seq_slot),
      .seq_rx_start          (seq_rx_start),
      .seq_rx_cmd            (seq_rx_cmd),
      .seq_rx_profile        (seq_rx_profile),
      .rx_seq_busy           (rx_seq_busy),
      .sched_seq_cpl_valid   (sched_seq_cpl_valid),
      .seq_sched_cpl_ready   (seq_sched_cpl_ready),
      .sched_seq_cpl         (sched_seq_cpl),
      .fe_eq_valid           (fe_eq_valid),
      .fe_eq_first           (fe_eq_first),
      .fe_eq_erasure         (fe_eq_erasure),
      .sync_sched_done       (sync_sched_done),
      .sync_sched_mark       (sync_sched_mark),
      .ilv_sched_rx_done     (ilv_sched_rx_done),
      .ilv_sched_gdet_ready  (ilv_sched_gdet_ready),
      .ilv_sched_gdet_done   (ilv_sched_gdet_done),
      .sched_ilv_gdet_start  (sched_ilv_gdet_start),
      .sched_ilv_gdet_slot   (sched_ilv_gdet_slot),
      .sched_ilv_gdet_abort  (sched_ilv_gdet_abort),
      .sched_ilv_ldpc_slot   (sched_ilv_ldpc_slot),
      .sched_ilv_ldpc_export (sched_ilv_ldpc_export),
      .sched_gdet_target     (sched_gdet_target),
      .sched_gdet_llr_scale  (sched_gdet_llr_scale),
      .sched_ldpc_start      (sched_ldpc_start),
      .sched_ldpc_local_iters(sched_ldpc_local_iters),
      .sched_ldpc_abort      (sched_ldpc_abort),
      .ldpc_sched_busy       (ldpc_sched_busy),
      .ldpc_ilv_load_req     (ldpc_ilv_load_req),
      .ldpc_sched_done       (ldpc_sched_done),
      .ldpc_sched_iters      (ldpc_sched_iters),
      .ldpc_sched_hd_valid   (ldpc_sched_hd_valid),
      .dec_live              (dec_live),
      .dec_job               (dec_job),
      .dec_seed              (dec_seed),
      .dec_tag               (dec_tag),
      .bind_rbuf             (bind_rbuf),
      .free_count            (free_count),
      .check_done            (check_done),
      .check_job             (check_job),
      .check_status          (check_status),
      .cpl_take              (cpl_take),
      .cpl_has_rbuf          (cpl_has_rbuf),
      .cpl_ok                (cpl_ok),
      .cpl_rbuf              (cpl_rbuf)
  );

  kr_sched_rbuf #(
      .DEC_CPC(DEC_CPC),
      .JOB_W  (JOB_W)
  ) u_rbuf (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dec_live            (dec_live),
      .dec_job             (dec_job),
      .dec_seed            (dec_seed),
      .dec_tag             (dec_tag),
      .ldpc_sched_done     (ldpc_sched_done),
      .ldpc_sched_converged(ldpc_sched_converged),
      .ldpc_sched_hd_valid (ldpc_sched_hd_valid),
      .ldpc_sched_hd_circ  (ldpc_sched_hd_circ),
      .ldpc_sched_hd       (ldpc_sched_hd),
      .sched_ldpc_hd_ready (sched_ldpc_hd_ready),
      .bind_rbuf           (bind_rbuf),
      .free_count          (free_count),
      .check_done          (check_done),
      .check_job           (check_job),
      .check_status        (check_status),
      .cpl_take            (cpl_take),
      .cpl_has_rbuf        (cpl_has_rbuf),
      .cpl_ok              (cpl_ok),
      .cpl_rbuf            (cpl_rbuf),
      .seq_sched_data_req  (seq_sched_data_req),
      .seq_sched_data_rbuf (seq_sched_data_rbuf),
      .sched_seq_data_valid(sched_seq_data_valid),
      .seq_sched_data_ready(seq_sched_data_ready),
      .sched_seq_data      (sched_seq_data),
      .sched_seq_data_last (sched_seq_data_last)
  );

endmodule
