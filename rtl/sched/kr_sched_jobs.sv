// Job records. Every admitted read gets a record at its receive start that
// follows it through reception, its global iterations and the output check
// until its completion is taken. Both decoders and the global bank are granted
// in deadline order without preemption, one job to an engine, and the sector
// pulse that is a job's deadline aborts it while it still holds its slot.
module kr_sched_jobs
  import kr_pkg::*;
#(
    parameter  int unsigned JOBS  = 8,
    localparam int unsigned JOB_W = $clog2(JOBS)
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  sector_pulse,
    // sequencer
    output logic                                                  sched_seq_admit,
    output logic     [                  SLOT_W-1:0]               sched_seq_slot,
    input  logic                                                  seq_rx_start,
    // Only the fields of a job record are taken from the command and profile
    // verilator lint_off UNUSEDSIGNAL
    input  rx_cmd_t                                               seq_rx_cmd,
    input  profile_t                                              seq_rx_profile,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                                  rx_seq_busy,
    output logic                                                  sched_seq_cpl_valid,
    input  logic                                                  seq_sched_cpl_ready,
    output rd_cpl_t                                               sched_seq_cpl,
    // receive path
    input  logic                                                  fe_eq_valid,
    input  logic                                                  fe_eq_first,
    input  logic     [                   LANES-1:0]               fe_eq_erasure,
    input  logic                                                  sync_sched_done,
    input  mark_e                                                 sync_sched_mark,
    input  logic                                                  ilv_sched_rx_done,
    input  logic                                                  ilv_sched_gdet_ready,
    input  logic     [           GLOBAL_PASSES-1:0]               ilv_sched_gdet_done,
    output logic                                                  sched_ilv_gdet_start,
    output logic     [                  SLOT_W-1:0]               sched_ilv_gdet_slot,
    output logic     [           GLOBAL_PASSES-1:0]               sched_ilv_gdet_abort,
    output logic     [                DECODERS-1:0][  SLOT_W-1:0] sched_ilv_ldpc_slot,
    output logic     [                DECODERS-1:0]               sched_ilv_ldpc_export,
    output logic     [             TARGET_TAPS-1:0][TARGET_W-1:0] sched_gdet_target,
    output logic     [                         7:0]               sched_gdet_llr_scale,
    // decoders
    output logic     [                DECODERS-1:0]               sched_ldpc_start,
    output logic     [                DECODERS-1:0][         2:0] sched_ldpc_local_iters,
    output logic     [                DECODERS-1:0]               sched_ldpc_abort,
    input  logic     [                DECODERS-1:0]               ldpc_sched_busy,
    input  logic     [                DECODERS-1:0]               ldpc_ilv_load_req,
    input  logic     [                DECODERS-1:0]               ldpc_sched_done,
    input  logic     [                DECODERS-1:0][         2:0] ldpc_sched_iters,
    input  logic     [                DECODERS-1:0]               ldpc_sched_hd_valid,
    // result buffers
    output logic     [                DECODERS-1:0]               dec_live,
    output logic     [                DECODERS-1:0][   JOB_W-1:0] dec_job,
    output logic     [                DECODERS-1:0][  LFSR_W-1:0] dec_seed,
    output logic     [                DECODERS-1:0][   TAG_W-1:0] dec_tag,
    input  logic     [                DECODERS-1:0][  RBUF_W-1:0] bind_rbuf,
    input  logic     [$clog2(RESULT_BUFFERS+1)-1:0]               free_count,
    input  logic                                                  check_done,
    input  logic     [                   JOB_W-1:0]               check_job,
    input  status_e                                               check_status,
    output logic                                                  cpl_take,
    output logic                                                  cpl_has_rbuf,
    output logic                                                  cpl_ok,
    output logic     [                  RBUF_W-1:0]               cpl_rbuf
);

  localparam int unsigned REMAIN_W = 3;

  typedef enum logic [3:0] {
    JOB_IDLE,
    JOB_RX,
    JOB_WAIT_DEC,
    JOB_DEC,
    JOB_WAIT_DET,
    JOB_DET,
    JOB_LAST_LOAD,
    JOB_LAST,
    JOB_HARD,
    JOB_CHECK,
    JOB_CPL
  } job_state_e;

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_RECEIVER,
    SLOT_HELD,
    SLOT_DECODER,
    SLOT_PASS
  } slot_owner_e;

  typedef struct packed {
    logic [CMD_TAG_W-1:0]                 tag;
    logic [SLOT_W-1:0]                    slot;
    logic [TAG_W-1:0]                     lba;
    logic [LFSR_W-1:0]                    seed;
    logic [TARGET_TAPS-1:0][TARGET_W-1:0] target;
    logic [7:0]                           llr_scale;
    logic [1:0]                           rounds_max;
    logic [2:0]                           local_max;
    mark_e                                mark;
    logic                                 expired;
    logic [1:0]                           rounds;
    logic [3:0]                           local_sum;
    logic [15:0]                          erasures;
    status_e                              status;
    logic [RBUF_W-1:0]                    rbuf;
    logic                                 has_rbuf;
    logic [DECODER_W-1:0]                 decoder;
  } job_t;

  job_state_e [JOBS-1:0] state_q;
  job_t [JOBS-1:0] job_q;
  logic [JOBS-1:0][REMAIN_W-1:0] remain_q;
  logic [JOBS-1:0][JOBS-1:0] older_q;
  slot_owner_e [SLOTS-1:0] slot_owner_q;

  // State classes
  logic [JOBS-1:0][SLOT_W-1:0] job_slot;
  logic [JOBS-1:0][RBUF_W-1:0] job_rbuf;
  logic [JOBS-1:0][DECODER_W-1:0] job_decoder;
  logic [JOBS-1:0] holds_slot;
  logic [JOBS-1:0] in_flight;
  logic [JOBS-1:0] is_idle;
  logic [JOBS-1:0] job_in_cpl;
  rd_cpl_t [JOBS-1:0] job_cpl;
  logic [JOBS-1:0] job_has_rbuf;

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      holds_slot[j] = (state_q[j] == JOB_RX) || (state_q[j] == JOB_WAIT_DEC) ||
          (state_q[j] == JOB_DEC) || (state_q[j] == JOB_WAIT_DET) ||
          (state_q[j] == JOB_DET) || (state_q[j] == JOB_LAST_LOAD);
      in_flight[j] = holds_slot[j] || (state_q[j] == JOB_LAST);
      is_idle[j] = (state_q[j] == JOB_IDLE);
      job_slot[j] = job_q[j].slot;
      job_rbuf[j] = job_q[j].rbuf;
      job_decoder[j] = job_q[j].decoder;
      job_in_cpl[j] = (state_q[j] == JOB_CPL);
      job_has_rbuf[j] = job_q[j].has_rbuf;
      job_cpl[j].tag = job_q[j].tag;
      job_cpl[j].status = job_q[j].status;
      job_cpl[j].global_iters = job_q[j].rounds;
      job_cpl[j].local_iters = job_q[j].local_sum;
      job_cpl[j].mark = job_q[j].mark;
      job_cpl[j].erasures = job_q[j].erasures;
      job_cpl[j].rbuf = job_rbuf[j];
    end
  end

  // Record for the next receive start
  logic [JOB_W-1:0] alloc_job;
  logic [JOBS-1:0] alloc_hot;
  logic [REMAIN_W-1:0] deadline;

  always_comb begin
    alloc_job = '0;
    for (int j = JOBS - 1; j >= 0; j--) begin
      if (is_idle[j]) begin
        alloc_job = JOB_W'(j);
      end
    end
    alloc_hot = is_idle & ~(is_idle - JOBS'(1));
  end

  assign deadline = (seq_rx_profile.deadline_pulses == '0) ? REMAIN_W'(4) :
      seq_rx_profile.deadline_pulses;

  // Reception order and erasure count
  logic decide_event;
  logic [JOB_W-1:0] decide_job;
  logic rx_end_event;
  logic [JOB_W-1:0] rx_end_job;
  logic erasure_end;
  logic [JOB_W-1:0] erasure_job;
  logic [15:0] erasure_total;

  kr_sched_rx #(
      .JOBS(JOBS)
  ) u_rx (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_rx_start     (seq_rx_start),
      .alloc_job        (alloc_job),
      .sync_sched_done  (sync_sched_done),
      .ilv_sched_rx_done(ilv_sched_rx_done),
      .fe_eq_valid      (fe_eq_valid),
      .fe_eq_first      (fe_eq_first),
      .fe_eq_erasure    (fe_eq_erasure),
      .decide_event     (decide_event),
      .decide_job       (decide_job),
      .rx_end_event     (rx_end_event),
      .rx_end_job       (rx_end_job),
      .erasure_end      (erasure_end),
      .erasure_job      (erasure_job),
      .erasure_total    (erasure_total)
  );

  // Deadline pulse
  logic [JOBS-1:0] expire;

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      expire[j] = sector_pulse && !is_idle[j] && (remain_q[j] == REMAIN_W'(1));
    end
  end

  // Engine requests. Every engine goes to the waiting job with the nearest
  // deadline as soon as it is free. Holding the bank for an earlier job whose
  // round still runs would leave it idle for up to a round, and the bank has
  // no such margin on a full-rate stream.
  logic [JOBS-1:0] dec_request;
  logic [JOBS-1:0] det_request;
  logic [JOBS-1:0] next_round_last;
  logic [JOBS-1:0][2:0] job_local_max;
  logic [JOBS-1:0][LFSR_W-1:0] job_seed;
  logic [JOBS-1:0][TAG_W-1:0] job_lba;
  logic [JOBS-1:0][TARGET_TAPS-1:0][TARGET_W-1:0] job_target;
  logic [JOBS-1:0][7:0] job_llr_scale;

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      next_round_last[j] = (32'(job_q[j].rounds) + 1 >=
                            ((job_q[j].rounds_max == 2'd0) ? 32'd3 : 32'(job_q[j].rounds_max)));
      dec_request[j] = (state_q[j] == JOB_WAIT_DEC);
      det_request[j] = (state_q[j] == JOB_WAIT_DET);
      job_local_max[j] = job_q[j].local_max;
      job_seed[j] = job_q[j].seed;
      job_lba[j] = job_q[j].lba;
      job_target[j] = job_q[j].target;
      job_llr_scale[j] = job_q[j].llr_scale;
    end
  end

  // Slots held
  logic [SLOTS-1:0] slot_held;
  logic [ JOBS-1:0] job_in_rx;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_held[s] = (slot_owner_q[s] != SLOT_FREE);
    end
    for (int j = 0; j < JOBS; j++) begin
      job_in_rx[j] = (state_q[j] == JOB_RX);
    end
  end

  // Picks
  logic [DECODERS-1:0] dec_idle;
  logic [DECODERS-1:0] dec_grant;
  logic dec_granted;
  logic [DECODER_W-1:0] grant_decoder;
  logic [JOBS-1:0] dec_pick_hot;
  logic [JOB_W-1:0] dec_pick;
  logic dec_pick_last;
  logic [SLOT_W-1:0] dec_pick_slot;
  logic [2:0] dec_pick_local;
  logic [LFSR_W-1:0] dec_pick_seed;
  logic [TAG_W-1:0] dec_pick_tag;
  logic det_pick_valid;
  logic [JOBS-1:0] det_pick_hot;
  logic [SLOT_W-1:0] det_pick_slot;
  logic [TARGET_TAPS-1:0][TARGET_W-1:0] det_pick_target;
  logic [7:0] det_pick_scale;
  logic [JOB_W-1:0] cpl_job;

  kr_sched_picks #(
      .JOBS    (JOBS),
      .REMAIN_W(REMAIN_W)
  ) u_picks (
      .clk                (clk),
      .rst_n              (rst_n),
      .sector_pulse       (sector_pulse),
      .seq_rx_start       (seq_rx_start),
      .slot_held          (slot_held),
      .is_idle            (is_idle),
      .in_flight          (in_flight),
      .job_in_rx          (job_in_rx),
      .free_count         (free_count),
      .sched_seq_admit    (sched_seq_admit),
      .sched_seq_slot     (sched_seq_slot),
      .rx_seq_busy        (rx_seq_busy),
      .dec_request        (dec_request),
      .det_request        (det_request),
      .remain             (remain_q),
      .older              (older_q),
      .job_next_round_last(next_round_last),
      .job_slot           (job_slot),
      .job_local_max      (job_local_max),
      .job_seed           (job_seed),
      .job_lba            (job_lba),
      .job_target         (job_target),
      .job_llr_scale      (job_llr_scale),
      .dec_idle           (dec_idle),
      .dec_grant          (dec_grant),
      .dec_granted        (dec_granted),
      .grant_decoder      (grant_decoder),
      .dec_pick_hot       (dec_pick_hot),
      .dec_pick           (dec_pick),
      .dec_pick_last      (dec_pick_last),
      .dec_pick_slot      (dec_pick_slot),
      .dec_pick_local     (dec_pick_local),
      .dec_pick_seed      (dec_pick_seed),
      .dec_pick_tag       (dec_pick_tag),
      .det_pick_valid     (det_pick_valid),
      .det_pick_hot       (det_pick_hot),
      .det_pick_slot      (det_pick_slot),
      .det_pick_target    (det_pick_target),
      .det_pick_scale     (det_pick_scale),
      .job_in_cpl         (job_in_cpl),
      .job_cpl            (job_cpl),
      .job_has_rbuf       (job_has_rbuf),
      .seq_sched_cpl_ready(seq_sched_cpl_ready),
      .sched_seq_cpl_valid(sched_seq_cpl_valid),
      .sched_seq_cpl      (sched_seq_cpl),
      .cpl_job            (cpl_job),
      .cpl_take           (cpl_take),
      .cpl_has_rbuf       (cpl_has_rbuf),
      .cpl_ok             (cpl_ok),
      .cpl_rbuf           (cpl_rbuf)
  );

  // Engines
  logic [JOBS-1:0] job_in_dec;
  logic [JOBS-1:0] job_in_last_load;
  logic [JOBS-1:0] job_in_hard;
  logic [JOBS-1:0] job_hard_first;
  logic [JOBS-1:0] job_round_done;
  logic [JOBS-1:0] job_load_end;
  logic [JOBS-1:0][2:0] job_iters;
  logic [JOBS-1:0][RBUF_W-1:0] job_bind_rbuf;
  logic det_grant;
  logic [JOBS-1:0] det_pass_done;

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      job_in_dec[j]       = (state_q[j] == JOB_DEC);
      job_in_last_load[j] = (state_q[j] == JOB_LAST_LOAD);
      job_in_hard[j]      = (state_q[j] == JOB_HARD);
    end
  end

  kr_sched_engines #(
      .JOBS(JOBS)
  ) u_engines (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sector_pulse          (sector_pulse),
      .dec_grant             (dec_grant),
      .dec_pick_hot          (dec_pick_hot),
      .dec_pick              (dec_pick),
      .dec_pick_last         (dec_pick_last),
      .dec_pick_slot         (dec_pick_slot),
      .dec_pick_local        (dec_pick_local),
      .dec_pick_seed         (dec_pick_seed),
      .dec_pick_tag          (dec_pick_tag),
      .det_pick_valid        (det_pick_valid),
      .det_pick_hot          (det_pick_hot),
      .det_pick_slot         (det_pick_slot),
      .det_pick_target       (det_pick_target),
      .det_pick_scale        (det_pick_scale),
      .expire                (expire),
      .job_in_dec            (job_in_dec),
      .job_in_last_load      (job_in_last_load),
      .job_in_hard           (job_in_hard),
      .job_decoder           (job_decoder),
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
      .bind_rbuf             (bind_rbuf),
      .dec_idle              (dec_idle),
      .dec_live              (dec_live),
      .dec_job               (dec_job),
      .dec_seed              (dec_seed),
      .dec_tag               (dec_tag),
      .job_hard_first        (job_hard_first),
      .job_round_done        (job_round_done),
      .job_load_end          (job_load_end),
      .job_iters             (job_iters),
      .job_bind_rbuf         (job_bind_rbuf),
      .det_grant             (det_grant),
      .det_pass_done         (det_pass_done)
  );

  // Record transitions. Each job names the next owner of the slot it touches,
  // so the slot table below is written from one-hot events instead of a slot
  // index computed inside the job loop.
  job_state_e [JOBS-1:0] state_next;
  logic [JOBS-1:0] owner_write;
  slot_owner_e [JOBS-1:0] owner_next;
  logic [JOBS-1:0][SLOTS-1:0] owner_slot;
  logic [JOBS-1:0] take_rbuf;
  logic [JOBS-1:0] count_round;
  logic [JOBS-1:0] set_status;
  status_e [JOBS-1:0] status_next;
  logic [JOBS-1:0] dec_granted_job;
  logic [JOBS-1:0] det_granted_job;
  logic [JOBS-1:0] alloc_now;
  logic [JOBS-1:0] decide_now;
  logic [JOBS-1:0] rx_end_now;

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      mark_e final_mark;

      alloc_now[j] = seq_rx_start && alloc_hot[j];
      decide_now[j] = decide_event && (decide_job == JOB_W'(j));
      rx_end_now[j] = rx_end_event && (rx_end_job == JOB_W'(j));
      dec_granted_job[j] = dec_granted && dec_pick_hot[j];
      det_granted_job[j] = det_grant && det_pick_hot[j];
      final_mark = decide_now[j] ? sync_sched_mark : job_q[j].mark;

      state_next[j] = state_q[j];
      owner_write[j] = 1'b0;
      owner_next[j] = SLOT_FREE;
      owner_slot[j] = SLOTS'(1) << job_slot[j];
      take_rbuf[j] = 1'b0;
      count_round[j] = 1'b0;
      set_status[j] = 1'b0;
      status_next[j] = ST_DEADLINE;

      unique case (state_q[j])
        JOB_IDLE: begin
          if (alloc_now[j]) begin
            state_next[j]  = JOB_RX;
            owner_write[j] = 1'b1;
            owner_next[j]  = SLOT_RECEIVER;
            owner_slot[j]  = SLOTS'(1) << seq_rx_cmd.slot;
          end
        end
        JOB_RX: begin
          if (rx_end_now[j]) begin
            owner_write[j] = 1'b1;
            if (job_q[j].expired || expire[j]) begin
              state_next[j] = JOB_CPL;
              set_status[j] = 1'b1;
            end else if (final_mark == MARK_NONE) begin
              state_next[j]  = JOB_CPL;
              set_status[j]  = 1'b1;
              status_next[j] = ST_SYNC_LOST;
            end else begin
              state_next[j] = JOB_WAIT_DEC;
              owner_next[j] = SLOT_HELD;
            end
          end
        end
        JOB_WAIT_DEC: begin
          if (expire[j]) begin
            state_next[j]  = JOB_CPL;
            set_status[j]  = 1'b1;
            owner_write[j] = 1'b1;
          end else if (dec_granted_job[j]) begin
            state_next[j]  = dec_pick_last ? JOB_LAST_LOAD : JOB_DEC;
            owner_write[j] = 1'b1;
            owner_next[j]  = SLOT_DECODER;
          end
        end
        JOB_DEC: begin
          if (job_hard_first[j]) begin
            state_next[j]  = JOB_HARD;
            take_rbuf[j]   = 1'b1;
            owner_write[j] = 1'b1;
          end else if (job_round_done[j]) begin
            count_round[j] = 1'b1;
            owner_write[j] = 1'b1;
            if (expire[j]) begin
              state_next[j] = JOB_CPL;
              set_status[j] = 1'b1;
            end else begin
              state_next[j] = JOB_WAIT_DET;
              owner_next[j] = SLOT_HELD;
            end
          end else if (expire[j]) begin
            state_next[j]  = JOB_CPL;
            set_status[j]  = 1'b1;
            owner_write[j] = 1'b1;
          end
        end
        JOB_LAST_LOAD: begin
          if (job_hard_first[j]) begin
            state_next[j]  = JOB_HARD;
            take_rbuf[j]   = 1'b1;
            owner_write[j] = 1'b1;
          end else if (job_load_end[j]) begin
            state_next[j]  = JOB_LAST;
            owner_write[j] = 1'b1;
          end else if (expire[j]) begin
            state_next[j]  = JOB_CPL;
            set_status[j]  = 1'b1;
            owner_write[j] = 1'b1;
          end
        end
        JOB_LAST: begin
          if (job_hard_first[j]) begin
            state_next[j] = JOB_HARD;
            take_rbuf[j]  = 1'b1;
          end else if (job_round_done[j]) begin
            state_next[j]  = JOB_CPL;
            count_round[j] = 1'b1;
            set_status[j]  = 1'b1;
            status_next[j] = ST_DECODE_FAIL;
          end
        end
        JOB_HARD: begin
          if (job_round_done[j]) begin
            state_next[j]  = JOB_CHECK;
            count_round[j] = 1'b1;
          end
        end
        JOB_WAIT_DET: begin
          if (expire[j]) begin
            state_next[j]  = JOB_CPL;
            set_status[j]  = 1'b1;
            owner_write[j] = 1'b1;
          end else if (det_granted_job[j]) begin
            state_next[j]  = JOB_DET;
            owner_write[j] = 1'b1;
            owner_next[j]  = SLOT_PASS;
          end
        end
        JOB_DET: begin
          if (expire[j]) begin
            state_next[j]  = JOB_CPL;
            set_status[j]  = 1'b1;
            owner_write[j] = 1'b1;
          end else if (det_pass_done[j]) begin
            state_next[j]  = JOB_WAIT_DEC;
            owner_write[j] = 1'b1;
            owner_next[j]  = SLOT_HELD;
          end
        end
        JOB_CHECK: begin
          if (check_done && (check_job == JOB_W'(j))) begin
            state_next[j]  = JOB_CPL;
            set_status[j]  = 1'b1;
            status_next[j] = check_status;
          end
        end
        JOB_CPL: begin
          if (cpl_take && (cpl_job == JOB_W'(j))) begin
            state_next[j] = JOB_IDLE;
          end
        end
        default: state_next[j] = JOB_IDLE;
      endcase
    end
  end

  // Records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= {JOBS{JOB_IDLE}};
      job_q    <= '0;
      remain_q <= '0;
      older_q  <= '0;
    end else begin
      for (int j = 0; j < JOBS; j++) begin
        state_q[j] <= state_next[j];
        if (sector_pulse && (remain_q[j] != '0)) begin
          remain_q[j] <= remain_q[j] - REMAIN_W'(1);
        end
        if (erasure_end && (erasure_job == JOB_W'(j))) begin
          job_q[j].erasures <= erasure_total;
        end
        if (alloc_now[j]) begin
          job_q[j]            <= '0;
          job_q[j].tag        <= seq_rx_cmd.tag;
          job_q[j].slot       <= seq_rx_cmd.slot;
          job_q[j].lba        <= seq_rx_cmd.lba[TAG_W-1:0];
          job_q[j].seed       <= seq_rx_cmd.seed;
          job_q[j].target     <= seq_rx_profile.target;
          job_q[j].llr_scale  <= seq_rx_profile.llr_scale;
          job_q[j].rounds_max <= seq_rx_profile.global_iters;
          job_q[j].local_max  <= seq_rx_profile.local_iters;
          job_q[j].mark       <= MARK_NONE;
          job_q[j].status     <= ST_OK;
          job_q[j].expired    <= sector_pulse && (deadline == REMAIN_W'(1));
          remain_q[j]         <= deadline - REMAIN_W'(sector_pulse);
          for (int k = 0; k < JOBS; k++) begin
            older_q[j][k] <= 1'b0;
            if (k != j) begin
              older_q[k][j] <= 1'b1;
            end
          end
        end
        if ((state_q[j] == JOB_RX) && decide_now[j]) begin
          job_q[j].mark <= sync_sched_mark;
        end
        if ((state_q[j] == JOB_RX) && expire[j]) begin
          job_q[j].expired <= 1'b1;
        end
        if (dec_granted_job[j]) begin
          job_q[j].decoder <= grant_decoder;
        end
        if (take_rbuf[j]) begin
          job_q[j].rbuf     <= job_bind_rbuf[j];
          job_q[j].has_rbuf <= 1'b1;
        end
        if (count_round[j]) begin
          job_q[j].rounds    <= job_q[j].rounds + 2'd1;
          job_q[j].local_sum <= job_q[j].local_sum + 4'(job_iters[j]);
        end
        if (set_status[j]) begin
          job_q[j].status <= status_next[j];
        end
      end
    end
  end

  // Slot table
  logic [SLOTS-1:0] slot_write;
  logic [SLOTS-1:0][2:0] slot_next;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_write[s] = 1'b0;
      slot_next[s]  = '0;
      for (int j = 0; j < JOBS; j++) begin
        if (owner_write[j] && owner_slot[j][s]) begin
          slot_write[s] = 1'b1;
          slot_next[s]  = slot_next[s] | owner_next[j];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_owner_q <= {SLOTS{SLOT_FREE}};
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_write[s]) begin
          slot_owner_q[s] <= slot_owner_e'(slot_next[s]);
        end
      end
    end
  end

endmodule
