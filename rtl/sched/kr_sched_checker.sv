// Scheduler invariants: slot ownership, one completion per admitted read,
// result-buffer binding and stream stability
module kr_sched_checker
  import kr_pkg::*;
#(
    parameter int unsigned JOBS  = 8,
    parameter int unsigned JOB_W = 3
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        seq_rx_start,
    // Only the tag and slot of a start are checked
    // verilator lint_off UNUSEDSIGNAL
    input rx_cmd_t                                     seq_rx_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input logic    [         JOB_W-1:0]                alloc_job,
    input logic                                        fe_eq_valid,
    input logic                                        fe_eq_first,
    input logic                                        erasure_end,
    input logic    [         JOB_W-1:0]                erasure_job,
    input logic                                        sched_seq_cpl_valid,
    input logic                                        seq_sched_cpl_ready,
    input rd_cpl_t                                     sched_seq_cpl,
    input logic                                        sched_seq_data_valid,
    input logic                                        seq_sched_data_ready,
    input logic    [        AXIS_W-1:0]                sched_seq_data,
    input logic                                        sched_seq_data_last,
    input logic    [      DECODERS-1:0]                sched_ldpc_start,
    input logic    [      DECODERS-1:0]                ldpc_sched_busy,
    input logic    [      DECODERS-1:0]                sched_ilv_ldpc_export,
    input logic                                        sched_ilv_gdet_start,
    input logic    [      DECODERS-1:0]                ldpc_sched_hd_valid,
    input logic    [          JOBS-1:0]                holds_slot,
    input logic    [          JOBS-1:0]                is_idle,
    input logic    [          JOBS-1:0][          3:0] job_state,
    input logic    [          JOBS-1:0][   SLOT_W-1:0] job_slot,
    input logic    [          JOBS-1:0][   RBUF_W-1:0] job_rbuf,
    input logic    [          JOBS-1:0][          2:0] job_remain,
    input logic    [          JOBS-1:0][DECODER_W-1:0] job_decoder,
    input logic    [      DECODERS-1:0][    JOB_W-1:0] dec_job,
    input logic    [ GLOBAL_PASSES-1:0][     JOBS-1:0] det_job_hot,
    input logic    [ GLOBAL_PASS_W-1:0]                det_next,
    input logic    [RESULT_BUFFERS-1:0][          2:0] rbuf_state,
    input logic                                        seq_sched_data_req,
    input logic    [        RBUF_W-1:0]                seq_sched_data_rbuf,
    input logic    [      DECODERS-1:0]                bind_now,
    input logic    [      DECODERS-1:0][   RBUF_W-1:0] bind_rbuf,
    input logic    [      DECODERS-1:0]                rbuf_filling,
    input logic    [      DECODERS-1:0][   RBUF_W-1:0] rbuf_fill,
    input logic                                        rbuf_check_start,
    input logic                                        rbuf_check_busy,
    input logic    [        RBUF_W-1:0]                rbuf_check,
    input logic                                        rbuf_out_start,
    input logic                                        rbuf_out_busy,
    input logic    [        RBUF_W-1:0]                rbuf_out,
    input logic    [RESULT_BUFFERS-1:0][    JOB_W-1:0] rbuf_job,
    input logic    [         SLOTS-1:0][          2:0] slot_owner,
    input logic    [      DECODERS-1:0]                dec_live,
    input logic    [ GLOBAL_PASSES-1:0]                det_live,
    input logic    [      DECODERS-1:0]                ldpc_ilv_load_req,
    input logic    [      DECODERS-1:0][   SLOT_W-1:0] sched_ilv_ldpc_slot,
    input logic    [        SLOT_W-1:0]                sched_ilv_gdet_slot,
    // Trace only
    input logic                                        sector_pulse,
    input logic                                        sched_seq_admit,
    input logic    [      DECODERS-1:0]                sched_ldpc_abort,
    input logic    [      DECODERS-1:0]                ldpc_sched_done,
    input logic    [      DECODERS-1:0]                ldpc_sched_converged,
    input logic    [ GLOBAL_PASSES-1:0]                sched_ilv_gdet_abort,
    input logic    [ GLOBAL_PASSES-1:0]                ilv_sched_gdet_done
);

  // State codes of the job, slot and buffer records
  localparam logic [3:0] JOB_IDLE = 4'd0;
  localparam logic [3:0] JOB_RX = 4'd1;
  localparam logic [3:0] JOB_WAIT_DEC = 4'd2;
  localparam logic [3:0] JOB_DEC = 4'd3;
  localparam logic [3:0] JOB_WAIT_DET = 4'd4;
  localparam logic [3:0] JOB_DET = 4'd5;
  localparam logic [3:0] JOB_LAST_LOAD = 4'd6;
  localparam logic [3:0] JOB_LAST = 4'd7;
  localparam logic [3:0] JOB_HARD = 4'd8;
  localparam logic [3:0] JOB_CHECK = 4'd9;
  localparam logic [3:0] JOB_CPL = 4'd10;
  localparam logic [2:0] SLOT_FREE = 3'd0;
  localparam logic [2:0] SLOT_RECEIVER = 3'd1;
  localparam logic [2:0] SLOT_HELD = 3'd2;
  localparam logic [2:0] SLOT_DECODER = 3'd3;
  localparam logic [2:0] SLOT_PASS = 3'd4;
  localparam logic [2:0] BUF_FREE = 3'd0;
  localparam logic [2:0] BUF_FILL = 3'd1;
  localparam logic [2:0] BUF_FILLED = 3'd2;
  localparam logic [2:0] BUF_CHECK = 3'd3;
  localparam logic [2:0] BUF_CHECKED = 3'd4;
  localparam logic [2:0] BUF_HELD = 3'd5;
  localparam logic [2:0] BUF_OUT = 3'd6;

  // Slot holders by job, and the owner that the job records imply
  logic [SLOTS-1:0][JOBS-1:0] slot_holders;
  logic [SLOTS-1:0][2:0] record_owner;
  logic [GLOBAL_PASSES-1:0][JOB_W-1:0] det_job;
  logic [GLOBAL_PASSES-1:0][SLOT_W-1:0] det_slot;
  logic [GLOBAL_PASS_W-1:0] det_started;

  always_comb begin
    slot_holders = '0;
    record_owner = '0;
    for (int j = 0; j < JOBS; j++) begin
      if (holds_slot[j]) begin
        slot_holders[job_slot[j]][j] = 1'b1;
        unique case (job_state[j])
          JOB_RX: record_owner[job_slot[j]] = SLOT_RECEIVER;
          JOB_WAIT_DEC, JOB_WAIT_DET: record_owner[job_slot[j]] = SLOT_HELD;
          JOB_DEC, JOB_LAST_LOAD: record_owner[job_slot[j]] = SLOT_DECODER;
          JOB_DET: record_owner[job_slot[j]] = SLOT_PASS;
          default: record_owner[job_slot[j]] = '1;
        endcase
      end
    end
    det_job = '0;
    for (int p = 0; p < GLOBAL_PASSES; p++) begin
      for (int j = 0; j < JOBS; j++) begin
        if (det_job_hot[p][j]) begin
          det_job[p] = det_job[p] | JOB_W'(j);
        end
      end
      det_slot[p] = job_slot[det_job[p]];
    end
  end

  // The pass that a start belongs to took its context in the cycle before
  assign det_started = det_next - 1'b1;

  // Assertions sample the same reset that the design uses asynchronously
  // verilator lint_off SYNCASYNCNET
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_holders[s]));
    a_slot_table :
    assert property (@(posedge clk) disable iff (!rst_n) slot_owner[s] == record_owner[s])
    else
      $error(
          "slot %0d: table %0d, records %0d", s, $sampled(slot_owner[s]), $sampled(record_owner[s])
      );

    // The same two as single expressions, for a proof
    f_one_owner :
    assert property (@(posedge clk) !rst_n || $onehot0(slot_holders[s]));
    f_slot_table :
    assert property (@(posedge clk) !rst_n || (slot_owner[s] == record_owner[s]));
  end
  // verilator lint_on SYNCASYNCNET

  a_start_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_rx_start |-> (slot_owner[seq_rx_cmd.slot] == SLOT_FREE) && (is_idle != '0));

  // Each engine touches only a slot that the table gives it and that its own
  // job holds, and the two decoders and the global bank never share a slot or
  // a job
  logic [DECODERS-1:0] on_slot;

  for (genvar d = 0; d < DECODERS; d++) begin : g_decoder
    logic own_slot;

    assign on_slot[d] = dec_live[d] &&
        ((job_state[dec_job[d]] == JOB_DEC) || (job_state[dec_job[d]] == JOB_LAST_LOAD));
    assign own_slot = (slot_owner[sched_ilv_ldpc_slot[d]] == SLOT_DECODER) &&
        (job_slot[dec_job[d]] == sched_ilv_ldpc_slot[d]) &&
        (job_decoder[dec_job[d]] == DECODER_W'(d));

    a_round_slot :
    assert property (@(posedge clk) disable iff (!rst_n) sched_ldpc_start[d] |-> own_slot);
    a_load_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_live[d] && ldpc_ilv_load_req[d] |-> own_slot);
    f_load_slot :
    assert property (@(posedge clk) !rst_n || !(dec_live[d] && ldpc_ilv_load_req[d]) || own_slot);
    for (genvar p = 0; p < GLOBAL_PASSES; p++) begin : g_pass_apart
      a_pass_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          on_slot[d] && det_live[p] |-> sched_ilv_ldpc_slot[d] != det_slot[p]);
    end
    a_decoder_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_ldpc_start[d] |-> !ldpc_sched_busy[d]);
    a_last_round_no_export :
    assert property (@(posedge clk) disable iff (!rst_n)
        sched_ldpc_start[d] && (job_state[dec_job[d]] == JOB_LAST_LOAD) |->
        !sched_ilv_ldpc_export[d]);
    a_round_job :
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_live[d] |-> job_decoder[dec_job[d]] == DECODER_W'(d));
  end

  a_decoders_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_live[0] && dec_live[1] |-> dec_job[0] != dec_job[1]);
  a_slots_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      on_slot[0] && on_slot[1] |-> sched_ilv_ldpc_slot[0] != sched_ilv_ldpc_slot[1]);
  f_slots_apart :
  assert property (@(posedge clk)
      !rst_n || !(on_slot[0] && on_slot[1]) ||
      (sched_ilv_ldpc_slot[0] != sched_ilv_ldpc_slot[1]));
  for (genvar p = 0; p < GLOBAL_PASSES; p++) begin : g_pass
    a_pass_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        det_live[p] |-> slot_owner[det_slot[p]] == SLOT_PASS);
    f_pass_slot :
    assert property (@(posedge clk)
        !rst_n || !det_live[p] || (slot_owner[det_slot[p]] == SLOT_PASS));
  end

  // Two passes in flight work for two jobs on two slots
  a_passes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (det_live == '1) |-> (det_job[0] != det_job[1]) && (det_slot[0] != det_slot[1]));
  f_passes_apart :
  assert property (@(posedge clk) !rst_n || (det_live != '1) || (det_slot[0] != det_slot[1]));

  // Reads outstanding by tag
  logic [CMD_QUEUE_DEPTH-1:0] outstanding_q;
  logic cpl_take;
  int live_jobs;

  assign cpl_take = sched_seq_cpl_valid && seq_sched_cpl_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      if (cpl_take) begin
        outstanding_q[sched_seq_cpl.tag] <= 1'b0;
      end
      if (seq_rx_start) begin
        outstanding_q[seq_rx_cmd.tag] <= 1'b1;
      end
    end
  end

  always_comb begin
    live_jobs = 0;
    for (int j = 0; j < JOBS; j++) begin
      live_jobs += int'(!is_idle[j]);
    end
  end

  a_start_new_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_rx_start |-> !outstanding_q[seq_rx_cmd.tag]);
  a_cpl_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      cpl_take |-> outstanding_q[sched_seq_cpl.tag]);
  a_no_lost_job :
  assert property (@(posedge clk) disable iff (!rst_n) live_jobs == $countones(outstanding_q));

  // A job that holds its slot after reception is always before its deadline
  for (genvar j = 0; j < JOBS; j++) begin : g_job
    a_slot_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        holds_slot[j] && (job_state[j] != JOB_RX) |-> job_remain[j] != '0);
  end

  // Global bank
  a_pass_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_ilv_gdet_start |-> (job_state[det_job[det_started]] == JOB_DET) &&
      (det_slot[det_started] == sched_ilv_gdet_slot));

  // Every read in flight has a free result buffer waiting for it, so a read
  // is started only while the free buffers outnumber the reads in flight
  int free_buffers;
  int flight_reads;

  always_comb begin
    free_buffers = 0;
    for (int b = 0; b < RESULT_BUFFERS; b++) begin
      free_buffers += int'(rbuf_state[b] == BUF_FREE);
    end
    flight_reads = 0;
    for (int j = 0; j < JOBS; j++) begin
      flight_reads += int'(holds_slot[j] || (job_state[j] == JOB_LAST));
    end
  end

  a_admit_buffers :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_rx_start |-> free_buffers > flight_reads);
  a_flight_buffers :
  assert property (@(posedge clk) disable iff (!rst_n) flight_reads <= free_buffers);
  f_admit_buffers :
  assert property (@(posedge clk) !rst_n || !seq_rx_start || (free_buffers > flight_reads));
  f_flight_buffers :
  assert property (@(posedge clk) !rst_n || (flight_reads <= free_buffers));

  // Result buffers
  logic [RESULT_BUFFERS-1:0][JOBS-1:0] rbuf_owner;

  always_comb begin
    rbuf_owner = '0;
    for (int j = 0; j < JOBS; j++) begin
      if ((job_state[j] == JOB_HARD) || (job_state[j] == JOB_CHECK) ||
          (job_state[j] == JOB_CPL)) begin
        if (32'(job_rbuf[j]) < RESULT_BUFFERS) begin
          rbuf_owner[job_rbuf[j]][j] = 1'b1;
        end
      end
    end
  end

  for (genvar d = 0; d < DECODERS; d++) begin : g_bind
    a_bind_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        bind_now[d] |-> rbuf_state[bind_rbuf[d]] == BUF_FREE);
    a_bind_on_beat :
    assert property (@(posedge clk) disable iff (!rst_n) bind_now[d] |-> ldpc_sched_hd_valid[d]);
    a_fill_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        rbuf_filling[d] |-> rbuf_state[rbuf_fill[d]] == BUF_FILL);
  end

  a_bind_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_now[0] && bind_now[1] |-> bind_rbuf[0] != bind_rbuf[1]);
  a_fill_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbuf_filling[0] && rbuf_filling[1] |-> rbuf_fill[0] != rbuf_fill[1]);

  // A buffer is bound to at most one sector. A record in CPL still names the
  // buffer of an OK read that its completion hands over, so only HARD and
  // CHECK count as bound. A buffer between fill and check names its job, and
  // that job names the buffer back.
  for (genvar b = 0; b < RESULT_BUFFERS; b++) begin : g_rbuf
    logic [JOBS-1:0] bound_jobs;
    logic in_job;
    logic named_back;

    always_comb begin
      for (int j = 0; j < JOBS; j++) begin
        bound_jobs[j] = rbuf_owner[b][j] && (job_state[j] != JOB_CPL);
      end
    end

    assign in_job = (rbuf_state[b] == BUF_FILL) || (rbuf_state[b] == BUF_FILLED) ||
        (rbuf_state[b] == BUF_CHECK) || (rbuf_state[b] == BUF_CHECKED);
    assign named_back = (job_rbuf[rbuf_job[b]] == RBUF_W'(b)) &&
        ((job_state[rbuf_job[b]] == JOB_HARD) || (job_state[rbuf_job[b]] == JOB_CHECK) ||
         (job_state[rbuf_job[b]] == JOB_CPL));

    a_one_binding :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bound_jobs));
    a_bound_not_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        (bound_jobs != '0) |-> rbuf_state[b] != BUF_FREE);
    a_buffer_job :
    assert property (@(posedge clk) disable iff (!rst_n) in_job |-> named_back);
    f_one_binding :
    assert property (@(posedge clk) !rst_n || $onehot0(bound_jobs));
    f_buffer_job :
    assert property (@(posedge clk) !rst_n || !in_job || named_back);
  end

  // Result-buffer users: the hard-decision writers, the checker and the output
  // reader. Each works on one buffer, in the state that belongs to it, and no
  // two of them share a buffer.
  logic check_active;
  logic out_active;

  assign check_active = rbuf_check_start || rbuf_check_busy;
  assign out_active   = rbuf_out_start || rbuf_out_busy;

  a_check_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active |-> rbuf_state[rbuf_check] == BUF_CHECK);
  a_out_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_active |-> rbuf_state[rbuf_out] == BUF_OUT);

  for (genvar b = 0; b < RESULT_BUFFERS; b++) begin : g_rbuf_user
    logic [DECODERS+1:0] users;

    always_comb begin
      users[DECODERS+1] = out_active && (rbuf_out == RBUF_W'(b));
      users[DECODERS]   = check_active && (rbuf_check == RBUF_W'(b));
      for (int d = 0; d < DECODERS; d++) begin
        users[d] = rbuf_filling[d] && (rbuf_fill[d] == RBUF_W'(b));
      end
    end

    a_one_user :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(users));
  end

  a_data_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_sched_data_req |-> rbuf_state[seq_sched_data_rbuf] == BUF_HELD);

  // Erasure counts. A record is the RECORD_WORDS valid words from the front
  // end's mark, and its count ends on its last word for the job of the start
  // that the mark follows.
  localparam int unsigned RECORD_LEFT_W = $clog2(RECORD_WORDS);

  logic [RECORD_LEFT_W-1:0] record_left_q;
  logic [JOB_W-1:0] start_job_q;
  logic [JOB_W-1:0] record_job_q;
  logic record_last;

  assign record_last = fe_eq_valid && !fe_eq_first && (record_left_q == RECORD_LEFT_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_left_q <= '0;
      start_job_q   <= '0;
      record_job_q  <= '0;
    end else begin
      if (seq_rx_start) begin
        start_job_q <= alloc_job;
      end
      if (fe_eq_first) begin
        record_left_q <= RECORD_LEFT_W'(RECORD_WORDS - 1);
        record_job_q  <= start_job_q;
      end else if (fe_eq_valid && (record_left_q != '0)) begin
        record_left_q <= record_left_q - 1'b1;
      end
    end
  end

  a_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fe_eq_first |-> fe_eq_valid);

  a_erasure_end :
  assert property (@(posedge clk) disable iff (!rst_n) erasure_end == record_last)
  else $error("erasure count not ended on the record's last word");

  a_erasure_job :
  assert property (@(posedge clk) disable iff (!rst_n) erasure_end |-> erasure_job == record_job_q);

  // Streams hold while stalled
  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_seq_cpl_valid && !seq_sched_cpl_ready |=> sched_seq_cpl_valid && $stable(
      sched_seq_cpl
  ));
  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_seq_data_valid && !seq_sched_data_ready |=>
      sched_seq_data_valid && $stable(
      sched_seq_data
  ) && $stable(
      sched_seq_data_last
  ));

  // Trace of jobs, slots and engines under +sched_trace, one line per event
  // and a summary at every sector pulse
  logic [31:0] cycle_q;
  logic [JOBS-1:0][3:0] job_state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q     <= '0;
      job_state_q <= '0;
    end else begin
      cycle_q     <= cycle_q + 1'b1;
      job_state_q <= job_state;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && $test$plusargs("sched_trace")) begin
      if (sector_pulse) begin
        string text;
        text = $sformatf(
            "sched %0d pulse admit %0d free %0d flight %0d jobs",
            cycle_q,
            sched_seq_admit,
            free_buffers,
            flight_reads
        );
        for (int j = 0; j < JOBS; j++) begin
          text = {text, $sformatf(" %0d:%0d/%0d/%0d", j, job_state[j], job_remain[j], job_slot[j])};
        end
        text = {text, " slots"};
        for (int s = 0; s < SLOTS; s++) begin
          text = {text, $sformatf(" %0d", slot_owner[s])};
        end
        text = {text, " rbufs"};
        for (int b = 0; b < RESULT_BUFFERS; b++) begin
          text = {text, $sformatf(" %0d", rbuf_state[b])};
        end
        $info("%s", text);
      end
      for (int j = 0; j < JOBS; j++) begin
        if (job_state[j] != job_state_q[j]) begin
          $info("sched %0d job %0d state %0d to %0d", cycle_q, j, job_state_q[j], job_state[j]);
        end
      end
      if (seq_rx_start) begin
        $info("sched %0d receive tag %0d slot %0d", cycle_q, seq_rx_cmd.tag, seq_rx_cmd.slot);
      end
      for (int d = 0; d < DECODERS; d++) begin
        if (sched_ldpc_start[d]) begin
          $info("sched %0d decoder %0d round start job %0d slot %0d", cycle_q, d, dec_job[d],
                sched_ilv_ldpc_slot[d]);
        end
        if (ldpc_sched_done[d]) begin
          $info("sched %0d decoder %0d round done job %0d converged %0d", cycle_q, d, dec_job[d],
                ldpc_sched_converged[d]);
        end
        if (sched_ldpc_abort[d]) begin
          $info("sched %0d decoder %0d round abort job %0d", cycle_q, d, dec_job[d]);
        end
      end
      if (sched_ilv_gdet_start) begin
        $info("sched %0d pass %0d start job %0d slot %0d", cycle_q, det_started,
              det_job[det_started], sched_ilv_gdet_slot);
      end
      for (int p = 0; p < GLOBAL_PASSES; p++) begin
        if (ilv_sched_gdet_done[p]) begin
          $info("sched %0d pass %0d done job %0d", cycle_q, p, det_job[p]);
        end
        if (sched_ilv_gdet_abort[p]) begin
          $info("sched %0d pass %0d abort job %0d", cycle_q, p, det_job[p]);
        end
      end
    end
  end

endmodule
