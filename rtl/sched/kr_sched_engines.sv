// Engines of the job records: the round control of each decoder and the
// global bank engine. Their round and pass events come back as one bit per
// job, so each record reads only its own bits.
module kr_sched_engines
  import kr_pkg::*;
#(
    parameter  int unsigned JOBS  = 8,
    localparam int unsigned JOB_W = $clog2(JOBS)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    sector_pulse,
    // picks
    input  logic [     DECODERS-1:0]                dec_grant,
    input  logic [         JOBS-1:0]                dec_pick_hot,
    input  logic [        JOB_W-1:0]                dec_pick,
    input  logic                                    dec_pick_last,
    input  logic [       SLOT_W-1:0]                dec_pick_slot,
    input  logic [              2:0]                dec_pick_local,
    input  logic [       LFSR_W-1:0]                dec_pick_seed,
    input  logic [        TAG_W-1:0]                dec_pick_tag,
    input  logic                                    det_pick_valid,
    input  logic [         JOBS-1:0]                det_pick_hot,
    input  logic [       SLOT_W-1:0]                det_pick_slot,
    input  logic [  TARGET_TAPS-1:0][ TARGET_W-1:0] det_pick_target,
    input  logic [              7:0]                det_pick_scale,
    // job states, one bit per job
    input  logic [         JOBS-1:0]                expire,
    input  logic [         JOBS-1:0]                job_in_dec,
    input  logic [         JOBS-1:0]                job_in_last_load,
    input  logic [         JOBS-1:0]                job_in_hard,
    input  logic [         JOBS-1:0][DECODER_W-1:0] job_decoder,
    // interleave buffer and bank
    input  logic                                    ilv_sched_gdet_ready,
    input  logic [GLOBAL_PASSES-1:0]                ilv_sched_gdet_done,
    output logic                                    sched_ilv_gdet_start,
    output logic [       SLOT_W-1:0]                sched_ilv_gdet_slot,
    output logic [GLOBAL_PASSES-1:0]                sched_ilv_gdet_abort,
    output logic [     DECODERS-1:0][   SLOT_W-1:0] sched_ilv_ldpc_slot,
    output logic [     DECODERS-1:0]                sched_ilv_ldpc_export,
    output logic [  TARGET_TAPS-1:0][ TARGET_W-1:0] sched_gdet_target,
    output logic [              7:0]                sched_gdet_llr_scale,
    // decoders
    output logic [     DECODERS-1:0]                sched_ldpc_start,
    output logic [     DECODERS-1:0][          2:0] sched_ldpc_local_iters,
    output logic [     DECODERS-1:0]                sched_ldpc_abort,
    input  logic [     DECODERS-1:0]                ldpc_sched_busy,
    input  logic [     DECODERS-1:0]                ldpc_ilv_load_req,
    input  logic [     DECODERS-1:0]                ldpc_sched_done,
    input  logic [     DECODERS-1:0][          2:0] ldpc_sched_iters,
    input  logic [     DECODERS-1:0]                ldpc_sched_hd_valid,
    input  logic [     DECODERS-1:0][   RBUF_W-1:0] bind_rbuf,
    // engine state
    output logic [     DECODERS-1:0]                dec_idle,
    output logic [     DECODERS-1:0]                dec_live,
    output logic [     DECODERS-1:0][    JOB_W-1:0] dec_job,
    output logic [     DECODERS-1:0][   LFSR_W-1:0] dec_seed,
    output logic [     DECODERS-1:0][    TAG_W-1:0] dec_tag,
    // events by job
    output logic [         JOBS-1:0]                job_hard_first,
    output logic [         JOBS-1:0]                job_round_done,
    output logic [         JOBS-1:0]                job_load_end,
    output logic [         JOBS-1:0][          2:0] job_iters,
    output logic [         JOBS-1:0][   RBUF_W-1:0] job_bind_rbuf,
    output logic                                    det_grant,
    output logic [         JOBS-1:0]                det_pass_done
);

  // Decoders
  logic [DECODERS-1:0][JOBS-1:0] dec_hot;
  logic [DECODERS-1:0] hard_first;
  logic [DECODERS-1:0] dec_done;
  logic [DECODERS-1:0] load_end;

  for (genvar d = 0; d < DECODERS; d++) begin : g_decoder
    kr_sched_dec #(
        .JOBS(JOBS)
    ) u_dec (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .grant                 (dec_grant[d]),
        .grant_job             (dec_pick_hot),
        .grant_index           (dec_pick),
        .grant_last            (dec_pick_last),
        .grant_slot            (dec_pick_slot),
        .grant_local_iters     (dec_pick_local),
        .grant_seed            (dec_pick_seed),
        .grant_tag             (dec_pick_tag),
        .expire                (expire),
        .job_in_dec            (job_in_dec),
        .job_in_last_load      (job_in_last_load),
        .job_in_hard           (job_in_hard),
        .sched_ldpc_start      (sched_ldpc_start[d]),
        .sched_ldpc_local_iters(sched_ldpc_local_iters[d]),
        .sched_ldpc_abort      (sched_ldpc_abort[d]),
        .sched_ilv_ldpc_slot   (sched_ilv_ldpc_slot[d]),
        .sched_ilv_ldpc_export (sched_ilv_ldpc_export[d]),
        .ldpc_sched_busy       (ldpc_sched_busy[d]),
        .ldpc_ilv_load_req     (ldpc_ilv_load_req[d]),
        .ldpc_sched_done       (ldpc_sched_done[d]),
        .ldpc_sched_hd_valid   (ldpc_sched_hd_valid[d]),
        .idle                  (dec_idle[d]),
        .live                  (dec_live[d]),
        .job                   (dec_hot[d]),
        .job_index             (dec_job[d]),
        .seed                  (dec_seed[d]),
        .tag                   (dec_tag[d]),
        .hard_first            (hard_first[d]),
        .round_done            (dec_done[d]),
        .load_end              (load_end[d])
    );
  end

  // Round events by job
  always_comb begin
    job_hard_first = '0;
    job_round_done = '0;
    job_load_end   = '0;
    for (int d = 0; d < DECODERS; d++) begin
      job_hard_first = job_hard_first | (dec_hot[d] & {JOBS{hard_first[d]}});
      job_round_done = job_round_done | (dec_hot[d] & {JOBS{dec_done[d]}});
      job_load_end   = job_load_end | (dec_hot[d] & {JOBS{load_end[d]}});
    end
    for (int j = 0; j < JOBS; j++) begin
      job_iters[j]     = ldpc_sched_iters[job_decoder[j]];
      job_bind_rbuf[j] = bind_rbuf[job_decoder[j]];
    end
  end

  // Global bank engine
  kr_sched_bank #(
      .JOBS(JOBS)
  ) u_bank (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sector_pulse        (sector_pulse),
      .pick_valid          (det_pick_valid),
      .pick_job            (det_pick_hot),
      .pick_slot           (det_pick_slot),
      .pick_target         (det_pick_target),
      .pick_llr_scale      (det_pick_scale),
      .expire              (expire),
      .ilv_sched_gdet_ready(ilv_sched_gdet_ready),
      .ilv_sched_gdet_done (ilv_sched_gdet_done),
      .sched_ilv_gdet_start(sched_ilv_gdet_start),
      .sched_ilv_gdet_slot (sched_ilv_gdet_slot),
      .sched_ilv_gdet_abort(sched_ilv_gdet_abort),
      .sched_gdet_target   (sched_gdet_target),
      .sched_gdet_llr_scale(sched_gdet_llr_scale),
      .grant               (det_grant),
      .pass_done           (det_pass_done)
  );

endmodule
