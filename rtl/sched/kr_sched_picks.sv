// Picks of the job records: admission to the lowest free slot, the
// deadline-order picks of a job for a decoder and a job for the global bank
// with the fields that the engine needs, and the completion register. The
// lowest idle decoder takes the decoder pick, so at most one decoder grant is
// made a cycle and the second decoder picks from the rest a cycle later.
module kr_sched_picks
  import kr_pkg::*;
#(
    parameter  int unsigned JOBS     = 8,
    parameter  int unsigned REMAIN_W = 3,
    localparam int unsigned JOB_W    = $clog2(JOBS),
    localparam int unsigned COUNT_W  = $clog2(RESULT_BUFFERS + 1)
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     sector_pulse,
    // admission
    input  logic                                                     seq_rx_start,
    input  logic    [      SLOTS-1:0]                                slot_held,
    input  logic    [       JOBS-1:0]                                is_idle,
    input  logic    [       JOBS-1:0]                                in_flight,
    input  logic    [       JOBS-1:0]                                job_in_rx,
    input  logic    [    COUNT_W-1:0]                                free_count,
    output logic                                                     sched_seq_admit,
    output logic    [     SLOT_W-1:0]                                sched_seq_slot,
    output logic                                                     rx_seq_busy,
    // job records
    input  logic    [       JOBS-1:0]                                dec_request,
    input  logic    [       JOBS-1:0]                                det_request,
    input  logic    [       JOBS-1:0][   REMAIN_W-1:0]               remain,
    input  logic    [       JOBS-1:0][       JOBS-1:0]               older,
    input  logic    [       JOBS-1:0]                                job_next_round_last,
    input  logic    [       JOBS-1:0][     SLOT_W-1:0]               job_slot,
    input  logic    [       JOBS-1:0][            2:0]               job_local_max,
    input  logic    [       JOBS-1:0][     LFSR_W-1:0]               job_seed,
    input  logic    [       JOBS-1:0][      TAG_W-1:0]               job_lba,
    input  logic    [       JOBS-1:0][TARGET_TAPS-1:0][TARGET_W-1:0] job_target,
    input  logic    [       JOBS-1:0][            7:0]               job_llr_scale,
    // decoder pick
    input  logic    [   DECODERS-1:0]                                dec_idle,
    output logic    [   DECODERS-1:0]                                dec_grant,
    output logic                                                     dec_granted,
    output logic    [  DECODER_W-1:0]                                grant_decoder,
    output logic    [       JOBS-1:0]                                dec_pick_hot,
    output logic    [      JOB_W-1:0]                                dec_pick,
    output logic                                                     dec_pick_last,
    output logic    [     SLOT_W-1:0]                                dec_pick_slot,
    output logic    [            2:0]                                dec_pick_local,
    output logic    [     LFSR_W-1:0]                                dec_pick_seed,
    output logic    [      TAG_W-1:0]                                dec_pick_tag,
    // bank pick
    output logic                                                     det_pick_valid,
    output logic    [       JOBS-1:0]                                det_pick_hot,
    output logic    [     SLOT_W-1:0]                                det_pick_slot,
    output logic    [TARGET_TAPS-1:0][   TARGET_W-1:0]               det_pick_target,
    output logic    [            7:0]                                det_pick_scale,
    // completion
    input  logic    [       JOBS-1:0]                                job_in_cpl,
    input  rd_cpl_t [       JOBS-1:0]                                job_cpl,
    input  logic    [       JOBS-1:0]                                job_has_rbuf,
    input  logic                                                     seq_sched_cpl_ready,
    output logic                                                     sched_seq_cpl_valid,
    output rd_cpl_t                                                  sched_seq_cpl,
    output logic    [      JOB_W-1:0]                                cpl_job,
    output logic                                                     cpl_take,
    output logic                                                     cpl_has_rbuf,
    output logic                                                     cpl_ok,
    output logic    [     RBUF_W-1:0]                                cpl_rbuf
);

  // Admission and the lowest free slot
  logic [SLOT_W-1:0] free_slot;
  logic free_slot_valid;
  logic [COUNT_W-1:0] flight_count;

  always_comb begin
    flight_count = '0;
    for (int j = 0; j < JOBS; j++) begin
      flight_count = flight_count + COUNT_W'(in_flight[j]);
    end
    free_slot = '0;
    free_slot_valid = 1'b0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!slot_held[s]) begin
        free_slot = SLOT_W'(s);
        free_slot_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_seq_admit <= 1'b0;
      sched_seq_slot  <= '0;
      rx_seq_busy     <= 1'b0;
    end else begin
      sched_seq_admit <= free_slot_valid && (|is_idle) && (free_count > flight_count) &&
          !seq_rx_start;
      sched_seq_slot <= free_slot;
      rx_seq_busy <= seq_rx_start || (|job_in_rx);
    end
  end

  // Engine picks
  logic dec_pick_valid;

  kr_sched_grant #(
      .JOBS    (JOBS),
      .REMAIN_W(REMAIN_W)
  ) u_dec_grant (
      .request     (dec_request),
      .remain      (remain),
      .older       (older),
      .grant_valid (dec_pick_valid),
      .grant_onehot(dec_pick_hot)
  );

  kr_sched_grant #(
      .JOBS    (JOBS),
      .REMAIN_W(REMAIN_W)
  ) u_det_grant (
      .request     (det_request),
      .remain      (remain),
      .older       (older),
      .grant_valid (det_pick_valid),
      .grant_onehot(det_pick_hot)
  );

  // Fields of the picked jobs, selected by their one-hot grants
  always_comb begin
    dec_pick_last   = |(dec_pick_hot & job_next_round_last);
    dec_pick        = '0;
    dec_pick_slot   = '0;
    dec_pick_local  = '0;
    dec_pick_seed   = '0;
    dec_pick_tag    = '0;
    det_pick_slot   = '0;
    det_pick_target = '0;
    det_pick_scale  = '0;
    for (int j = 0; j < JOBS; j++) begin
      if (dec_pick_hot[j]) begin
        dec_pick       = dec_pick | JOB_W'(j);
        dec_pick_slot  = dec_pick_slot | job_slot[j];
        dec_pick_local = dec_pick_local | job_local_max[j];
        dec_pick_seed  = dec_pick_seed | job_seed[j];
        dec_pick_tag   = dec_pick_tag | job_lba[j];
      end
      if (det_pick_hot[j]) begin
        det_pick_slot   = det_pick_slot | job_slot[j];
        det_pick_target = det_pick_target | job_target[j];
        det_pick_scale  = det_pick_scale | job_llr_scale[j];
      end
    end
  end

  // Lowest idle decoder
  always_comb begin
    dec_grant = '0;
    grant_decoder = '0;
    for (int d = DECODERS - 1; d >= 0; d--) begin
      if (dec_idle[d]) begin
        dec_grant = '0;
        dec_grant[d] = dec_pick_valid && !sector_pulse;
        grant_decoder = DECODER_W'(d);
      end
    end
    dec_granted = |dec_grant;
  end

  // Completion register
  logic cpl_valid_q;
  logic [JOB_W-1:0] cpl_job_q;
  logic cpl_pick_valid;
  logic [JOB_W-1:0] cpl_pick;

  always_comb begin
    cpl_pick_valid = 1'b0;
    cpl_pick = '0;
    for (int j = JOBS - 1; j >= 0; j--) begin
      if (job_in_cpl[j] && !(cpl_valid_q && (cpl_job_q == JOB_W'(j)))) begin
        cpl_pick_valid = 1'b1;
        cpl_pick = JOB_W'(j);
      end
    end
  end

  assign cpl_job = cpl_job_q;
  assign cpl_take = cpl_valid_q && seq_sched_cpl_ready;
  assign cpl_has_rbuf = job_has_rbuf[cpl_job_q];
  assign cpl_ok = (job_cpl[cpl_job_q].status == ST_OK);
  assign cpl_rbuf = job_cpl[cpl_job_q].rbuf;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_valid_q   <= 1'b0;
      cpl_job_q     <= '0;
      sched_seq_cpl <= '0;
    end else if (!cpl_valid_q) begin
      if (cpl_pick_valid) begin
        cpl_valid_q <= 1'b1;
        cpl_job_q <= cpl_pick;
        sched_seq_cpl <= job_cpl[cpl_pick];
      end
    end else if (seq_sched_cpl_ready) begin
      cpl_valid_q <= 1'b0;
    end
  end

  assign sched_seq_cpl_valid = cpl_valid_q;

endmodule
