// Proof harness for slot ownership and job bookkeeping in the scheduler's job records
// Every input of the job records is free. Each slot must have at most one
// holding job, the slot table must agree with the job records, and the
// decoders and the global bank may touch only a slot that the table gives them.
// A read picked freely at its start must stay in exactly one record until
// its one completion, so no read is lost or completed twice.
module kr_sched_jobs_proof
  import kr_pkg::*;
#(
    parameter  int unsigned JOBS  = 8,
    localparam int unsigned JOB_W = $clog2(JOBS)
) (
    input logic clk,
    input logic rst_n,
    input logic sector_pulse,
    input rx_cmd_t rx_cmd_fields,
    input logic start_request,
    input logic mark_pick,
    input profile_t seq_rx_profile,
    input logic seq_sched_cpl_ready,
    input logic fe_eq_valid,
    input logic fe_eq_first,
    input logic [LANES-1:0] fe_eq_erasure,
    input logic sync_sched_done,
    input mark_e sync_sched_mark,
    input logic ilv_sched_rx_done,
    input logic ilv_sched_gdet_ready,
    input logic [GLOBAL_PASSES-1:0] ilv_sched_gdet_done,
    input logic [DECODERS-1:0] ldpc_sched_busy,
    input logic [DECODERS-1:0] ldpc_ilv_load_req,
    input logic [DECODERS-1:0] ldpc_sched_done,
    input logic [DECODERS-1:0][2:0] ldpc_sched_iters,
    input logic [DECODERS-1:0] ldpc_sched_hd_valid,
    input logic [DECODERS-1:0][RBUF_W-1:0] bind_rbuf,
    input logic [$clog2(RESULT_BUFFERS+1)-1:0] free_count,
    input logic check_done,
    input logic [JOB_W-1:0] check_job,
    input status_e check_status
);

  logic    seq_rx_start;
  rx_cmd_t seq_rx_cmd;

  logic sched_seq_admit;
  logic [SLOT_W-1:0] sched_seq_slot;
  logic rx_seq_busy;
  logic sched_seq_cpl_valid;
  rd_cpl_t sched_seq_cpl;
  logic sched_ilv_gdet_start;
  logic [SLOT_W-1:0] sched_ilv_gdet_slot;
  logic [GLOBAL_PASSES-1:0] sched_ilv_gdet_abort;
  logic [DECODERS-1:0][SLOT_W-1:0] sched_ilv_ldpc_slot;
  logic [DECODERS-1:0] sched_ilv_ldpc_export;
  logic [TARGET_TAPS-1:0][TARGET_W-1:0] sched_gdet_target;
  logic [7:0] sched_gdet_llr_scale;
  logic [DECODERS-1:0] sched_ldpc_start;
  logic [DECODERS-1:0][2:0] sched_ldpc_local_iters;
  logic [DECODERS-1:0] sched_ldpc_abort;
  logic [DECODERS-1:0] dec_live;
  logic [DECODERS-1:0][JOB_W-1:0] dec_job;
  logic [DECODERS-1:0][LFSR_W-1:0] dec_seed;
  logic [DECODERS-1:0][TAG_W-1:0] dec_tag;
  logic cpl_take;
  logic cpl_has_rbuf;
  logic cpl_ok;
  logic [RBUF_W-1:0] cpl_rbuf;

  kr_sched_jobs #(
      .JOBS(JOBS)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .sector_pulse(sector_pulse),
      .sched_seq_admit(sched_seq_admit),
      .sched_seq_slot(sched_seq_slot),
      .seq_rx_start(seq_rx_start),
      .seq_rx_cmd(seq_rx_cmd),
      .seq_rx_profile(seq_rx_profile),
      .rx_seq_busy(rx_seq_busy),
      .sched_seq_cpl_valid(sched_seq_cpl_valid),
      .seq_sched_cpl_ready(seq_sched_cpl_ready),
      .sched_seq_cpl(sched_seq_cpl),
      .fe_eq_valid(fe_eq_valid),
      .fe_eq_first(fe_eq_first),
      .fe_eq_erasure(fe_eq_erasure),
      .sync_sched_done(sync_sched_done),
      .sync_sched_mark(sync_sched_mark),
      .ilv_sched_rx_done(ilv_sched_rx_done),
      .ilv_sched_gdet_ready(ilv_sched_gdet_ready),
      .ilv_sched_gdet_done(ilv_sched_gdet_done),
      .sched_ilv_gdet_start(sched_ilv_gdet_start),
      .sched_ilv_gdet_slot(sched_ilv_gdet_slot),
      .sched_ilv_gdet_abort(sched_ilv_gdet_abort),
      .sched_ilv_ldpc_slot(sched_ilv_ldpc_slot),
      .sched_ilv_ldpc_export(sched_ilv_ldpc_export),
      .sched_gdet_target(sched_gdet_target),
      .sched_gdet_llr_scale(sched_gdet_llr_scale),
      .sched_ldpc_start(sched_ldpc_start),
      .sched_ldpc_local_iters(sched_ldpc_local_iters),
      .sched_ldpc_abort(sched_ldpc_abort),
      .ldpc_sched_busy(ldpc_sched_busy),
      .ldpc_ilv_load_req(ldpc_ilv_load_req),
      .ldpc_sched_done(ldpc_sched_done),
      .ldpc_sched_iters(ldpc_sched_iters),
      .ldpc_sched_hd_valid(ldpc_sched_hd_valid),
      .dec_live(dec_live),
      .dec_job(dec_job),
      .dec_seed(dec_seed),
      .dec_tag(dec_tag),
      .bind_rbuf(bind_rbuf),
      .free_count(free_count),
      .check_done(check_done),
      .check_job(check_job),
      .check_status(check_status),
      .cpl_take(cpl_take),
      .cpl_has_rbuf(cpl_has_rbuf),
      .cpl_ok(cpl_ok),
      .cpl_rbuf(cpl_rbuf)
  );

  // Sequencer side: a read or replay start is decided while the scheduler
  // admits, and reaches the records a cycle later with the offered slot
  logic start_now;

  assign start_now = start_request && sched_seq_admit && !seq_rx_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_rx_start <= 1'b0;
      seq_rx_cmd   <= '0;
    end else begin
      seq_rx_start <= start_now;
      if (start_now) begin
        seq_rx_cmd <= rx_cmd_fields;
        seq_rx_cmd.slot <= sched_seq_slot;
      end
    end
  end

  // Decoder side: after a start each decoder loads its slot in one unbroken
  // stretch, and gives hard decisions and then its done only after the load
  typedef enum logic [1:0] {
    DECODER_IDLE,
    DECODER_ARMED,
    DECODER_LOAD,
    DECODER_RUN
  } decoder_e;

  decoder_e [DECODERS-1:0] decoder_q;

  for (genvar d = 0; d < DECODERS; d++) begin : g_decoder_model
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        decoder_q[d] <= DECODER_IDLE;
      end else if (sched_ldpc_abort[d]) begin
        decoder_q[d] <= DECODER_IDLE;
      end else if (sched_ldpc_start[d]) begin
        decoder_q[d] <= DECODER_ARMED;
      end else begin
        unique case (decoder_q[d])
          DECODER_ARMED: begin
            if (ldpc_ilv_load_req[d]) begin
              decoder_q[d] <= DECODER_LOAD;
            end
          end
          DECODER_LOAD: begin
            if (!ldpc_ilv_load_req[d]) begin
              decoder_q[d] <= DECODER_RUN;
            end
          end
          DECODER_RUN: begin
            if (ldpc_sched_done[d]) begin
              decoder_q[d] <= DECODER_IDLE;
            end
          end
          default: ;
        endcase
      end
    end

    always_comb begin
      if ((decoder_q[d] == DECODER_IDLE) || (decoder_q[d] == DECODER_RUN)) begin
        assume (!ldpc_ilv_load_req[d]);
      end
      if (decoder_q[d] != DECODER_RUN) begin
        assume (!ldpc_sched_done[d]);
        assume (!ldpc_sched_hd_valid[d]);
      end
      // Done comes two cycles after the last hard-decision beat
      assume (!(ldpc_sched_hd_valid[d] && ldpc_sched_done[d]));
    end
  end

  // Global bank side: the buffer takes its pass contexts in turn, and gives
  // a context's done only for a pass that was started in it. An aborted pass
  // still runs to its done, because the buffer drains the bank. Its ready is
  // free.
  logic [GLOBAL_PASSES-1:0] pass_running_q;
  logic [GLOBAL_PASS_W-1:0] pass_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_running_q <= '0;
      pass_next_q    <= '0;
    end else begin
      if (sched_ilv_gdet_start) begin
        pass_next_q <= pass_next_q + 1'b1;
      end
      for (int p = 0; p < GLOBAL_PASSES; p++) begin
        if (sched_ilv_gdet_start && (pass_next_q == GLOBAL_PASS_W'(p))) begin
          pass_running_q[p] <= 1'b1;
        end else if (ilv_sched_gdet_done[p]) begin
          pass_running_q[p] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < GLOBAL_PASSES; p++) begin
      if (!pass_running_q[p]) begin
        assume (!ilv_sched_gdet_done[p]);
      end
    end
  end

  // The followed read. The sequencer never starts a read with the tag of one
  // that has not completed, because the tag is its queue entry.
  logic marked_q;
  logic outstanding_q;
  logic reused_q;
  logic [CMD_TAG_W-1:0] mark_tag_q;
  logic mark_now;
  logic mark_done;

  assign mark_now  = seq_rx_start && mark_pick && !marked_q;
  assign mark_done = cpl_take && outstanding_q && (sched_seq_cpl.tag == mark_tag_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked_q      <= 1'b0;
      outstanding_q <= 1'b0;
      reused_q      <= 1'b0;
      mark_tag_q    <= '0;
    end else if (mark_now) begin
      marked_q      <= 1'b1;
      outstanding_q <= 1'b1;
      mark_tag_q    <= seq_rx_cmd.tag;
    end else if (mark_done) begin
      outstanding_q <= 1'b0;
    end else if (marked_q && seq_rx_start && (seq_rx_cmd.tag == mark_tag_q)) begin
      reused_q <= 1'b1;
    end
  end

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      if (seq_rx_start && !u_jobs.is_idle[j]) begin
        assume (seq_rx_cmd.tag != u_jobs.job_q[j].tag);
      end
    end
  end

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // State codes of the job and slot records
  localparam logic [3:0] JOB_RX = 4'd1;
  localparam logic [3:0] JOB_WAIT_DEC = 4'd2;
  localparam logic [3:0] JOB_DEC = 4'd3;
  localparam logic [3:0] JOB_WAIT_DET = 4'd4;
  localparam logic [3:0] JOB_DET = 4'd5;
  localparam logic [3:0] JOB_LAST_LOAD = 4'd6;
  localparam logic [2:0] SLOT_FREE = 3'd0;
  localparam logic [2:0] SLOT_RECEIVER = 3'd1;
  localparam logic [2:0] SLOT_HELD = 3'd2;
  localparam logic [2:0] SLOT_DECODER = 3'd3;
  localparam logic [2:0] SLOT_PASS = 3'd4;

  // Slot holders by job, and the owner that the job records imply
  logic [SLOTS-1:0][JOBS-1:0] slot_holders;
  logic [SLOTS-1:0][2:0] record_owner;
  logic [SLOTS-1:0] record_known;

  always_comb begin
    slot_holders = '0;
    record_owner = '0;
    record_known = '1;
    for (int j = 0; j < JOBS; j++) begin
      if (u_jobs.holds_slot[j]) begin
        slot_holders[u_jobs.job_slot[j]][j] = 1'b1;
        unique case (4'(u_jobs.state_q[j]))
          JOB_RX: record_owner[u_jobs.job_slot[j]] = SLOT_RECEIVER;
          JOB_WAIT_DEC, JOB_WAIT_DET: record_owner[u_jobs.job_slot[j]] = SLOT_HELD;
          JOB_DEC, JOB_LAST_LOAD: record_owner[u_jobs.job_slot[j]] = SLOT_DECODER;
          JOB_DET: record_owner[u_jobs.job_slot[j]] = SLOT_PASS;
          default: record_known[u_jobs.job_slot[j]] = 1'b0;
        endcase
      end
    end
  end

  // Invariants that close the induction: the engines and their models agree
  // with the job records
  localparam logic [3:0] JOB_LAST = 4'd7;
  localparam logic [3:0] JOB_HARD = 4'd8;
  localparam logic [3:0] JOB_CPL = 4'd10;
  localparam logic [1:0] DEC_ARM = 2'd1;
  localparam logic [1:0] DEC_RUN = 2'd2;
  localparam logic [1:0] DEC_DRAIN = 2'd3;

  // Decoder engines as seen from the records
  logic [DECODERS-1:0][1:0] dec_state;
  logic [DECODERS-1:0] dec_engine_live;
  logic [DECODERS-1:0][JOBS-1:0] dec_engine_job;
  logic [DECODERS-1:0][JOB_W-1:0] dec_engine_index;
  logic [DECODERS-1:0] dec_load_req;
  logic [DECODERS-1:0][3:0] dec_job_state;
  logic [DECODERS-1:0] dec_loading;

  for (genvar d = 0; d < DECODERS; d++) begin : g_decoder_state
    assign dec_state[d] = 2'(u_jobs.u_engines.g_decoder[d].u_dec.state_q);
    assign dec_engine_live[d] = u_jobs.u_engines.g_decoder[d].u_dec.live_q;
    assign dec_engine_job[d] = u_jobs.u_engines.g_decoder[d].u_dec.job_q;
    assign dec_engine_index[d] = u_jobs.u_engines.g_decoder[d].u_dec.job_index;
    assign dec_load_req[d] = u_jobs.u_engines.g_decoder[d].u_dec.load_req_q;
    assign dec_job_state[d] = 4'(u_jobs.state_q[dec_engine_index[d]]);
    assign dec_loading[d] = dec_engine_live[d] && (dec_job_state[d] inside {JOB_DEC, JOB_LAST_LOAD});
  end

  // Global bank engine: its passes in flight, and the context of the last
  // start, whose slot the start register still holds
  logic [GLOBAL_PASSES-1:0] bank_busy;
  logic [GLOBAL_PASSES-1:0] bank_live;
  logic [GLOBAL_PASSES-1:0][JOBS-1:0] bank_job;
  logic [GLOBAL_PASS_W-1:0] bank_next;
  logic [GLOBAL_PASS_W-1:0] bank_last;
  logic [JOBS-1:0] job_on_pass;
  logic [JOBS-1:0] job_on_two_passes;

  assign bank_busy = u_jobs.u_engines.u_bank.busy_q;
  assign bank_live = u_jobs.u_engines.u_bank.live_q;
  assign bank_job  = u_jobs.u_engines.u_bank.job_q;
  assign bank_next = u_jobs.u_engines.u_bank.next_q;
  assign bank_last = bank_next - 1'b1;

  always_comb begin
    job_on_pass = '0;
    job_on_two_passes = '0;
    for (int p = 0; p < GLOBAL_PASSES; p++) begin
      job_on_two_passes = job_on_two_passes | (job_on_pass & (bank_live[p] ? bank_job[p] : '0));
      job_on_pass = job_on_pass | (bank_live[p] ? bank_job[p] : '0);
    end
  end

  // Jobs on a decoder, by job
  logic [JOBS-1:0] job_on_decoder;
  logic [JOBS-1:0] job_on_two_decoders;

  always_comb begin
    job_on_decoder = '0;
    job_on_two_decoders = '0;
    for (int d = 0; d < DECODERS; d++) begin
      job_on_two_decoders = job_on_two_decoders |
          (job_on_decoder & (dec_engine_live[d] ? dec_engine_job[d] : '0));
      job_on_decoder = job_on_decoder | (dec_engine_live[d] ? dec_engine_job[d] : '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int j = 0; j < JOBS; j++) begin
        assert (4'(u_jobs.state_q[j]) <= JOB_CPL);
        for (int k = 0; k < JOBS; k++) begin
          if ((k != j) && !u_jobs.is_idle[j] && !u_jobs.is_idle[k]) begin
            assert (u_jobs.older_q[j][k] != u_jobs.older_q[k][j]);
          end
        end
        assert ((4'(u_jobs.state_q[j]) inside {JOB_DEC, JOB_LAST_LOAD, JOB_LAST, JOB_HARD}) ==
                job_on_decoder[j]);
        assert ((4'(u_jobs.state_q[j]) == JOB_DET) == job_on_pass[j]);
        if (bank_live[bank_last] && bank_job[bank_last][j]) begin
          assert (sched_ilv_gdet_slot == u_jobs.job_slot[j]);
        end
      end
      assert (job_on_two_decoders == '0);
      assert (job_on_two_passes == '0);
      assert (bank_next == pass_next_q + GLOBAL_PASS_W'(sched_ilv_gdet_start));
      for (int p = 0; p < GLOBAL_PASSES; p++) begin
        assert (!bank_live[p] ||
                ((bank_job[p] != '0) && ((bank_job[p] & (bank_job[p] - 1'b1)) == '0)));
        assert (!bank_live[p] || bank_busy[p]);
        assert (bank_busy[p] == (pass_running_q[p] ||
                                 (sched_ilv_gdet_start && (bank_last == GLOBAL_PASS_W'(p)))));
      end
    end
  end

  for (genvar d = 0; d < DECODERS; d++) begin : g_decoder_invariants
    always_comb begin
      if (rst_n) begin
        assert (dec_engine_live[d] == ((dec_state[d] == DEC_ARM) || (dec_state[d] == DEC_RUN)));
        if (dec_engine_live[d]) begin
          assert (dec_engine_job[d] == (JOBS'(1) << dec_engine_index[d]));
        end
        if (decoder_q[d] != DECODER_IDLE) begin
          assert ((dec_state[d] == DEC_RUN) || ((dec_state[d] == DEC_DRAIN) && sched_ldpc_abort[d]));
        end
        if (((decoder_q[d] == DECODER_ARMED) || (decoder_q[d] == DECODER_LOAD)) &&
            !sched_ldpc_abort[d]) begin
          assert (dec_loading[d]);
        end
        if (decoder_q[d] == DECODER_LOAD) begin
          assert (dec_load_req[d]);
        end
        if (decoder_q[d] == DECODER_ARMED) begin
          assert (!dec_load_req[d]);
        end
        if ((decoder_q[d] == DECODER_IDLE) && (dec_state[d] == DEC_RUN)) begin
          assert (sched_ldpc_start[d]);
        end
        if (sched_ldpc_start[d]) begin
          assert (dec_loading[d] && !dec_load_req[d]);
          assert (decoder_q[d] == DECODER_IDLE);
        end
        if ((decoder_q[d] == DECODER_RUN) && dec_engine_live[d]) begin
          assert (dec_job_state[d] != JOB_LAST_LOAD);
        end
        if (dec_loading[d]) begin
          assert (sched_ilv_ldpc_slot[d] == u_jobs.job_slot[dec_engine_index[d]]);
        end
      end
    end
  end

  // Records that hold the followed read
  logic [JOBS-1:0] mark_holders;

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      mark_holders[j] = !u_jobs.is_idle[j] && (u_jobs.job_q[j].tag == mark_tag_q);
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      assert (!seq_rx_start || (|u_jobs.is_idle));
      assert (!outstanding_q || marked_q);
      assert (!reused_q || (marked_q && !outstanding_q));
      if (marked_q && !reused_q) begin
        assert ($countones(mark_holders) == (outstanding_q ? 1 : 0));
      end
      if (cpl_take && marked_q && !reused_q && (sched_seq_cpl.tag == mark_tag_q)) begin
        assert (outstanding_q);
      end
      if (u_jobs.u_picks.cpl_valid_q) begin
        assert ((4'(u_jobs.state_q[u_jobs.u_picks.cpl_job_q]) == JOB_CPL) &&
                (sched_seq_cpl.tag == u_jobs.job_q[u_jobs.u_picks.cpl_job_q].tag));
      end
      for (int s = 0; s < SLOTS; s++) begin
        assert ((slot_holders[s] & (slot_holders[s] - 1'b1)) == '0);
        assert (record_known[s] && (3'(u_jobs.slot_owner_q[s]) == record_owner[s]));
      end
      for (int d = 0; d < DECODERS; d++) begin
        if (dec_engine_live[d] && ldpc_ilv_load_req[d]) begin
          assert (3'(u_jobs.slot_owner_q[sched_ilv_ldpc_slot[d]]) == SLOT_DECODER);
          for (int e = 0; e < DECODERS; e++) begin
            if ((e != d) && dec_engine_live[e] && ldpc_ilv_load_req[e]) begin
              assert (sched_ilv_ldpc_slot[e] != sched_ilv_ldpc_slot[d]);
            end
          end
        end
      end
      if (bank_live[bank_last]) begin
        assert (3'(u_jobs.slot_owner_q[sched_ilv_gdet_slot]) == SLOT_PASS);
      end
      for (int j = 0; j < JOBS; j++) begin
        if (job_on_pass[j]) begin
          assert (3'(u_jobs.slot_owner_q[u_jobs.job_slot[j]]) == SLOT_PASS);
        end
      end
      if (seq_rx_start) begin
        assert (3'(u_jobs.slot_owner_q[seq_rx_cmd.slot]) == SLOT_FREE);
      end
    end
  end

endmodule
