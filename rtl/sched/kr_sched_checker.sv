// Scheduler invariants: slot ownership, one completion per admitted read,
// result-buffer binding and stream stability
module kr_sched_checker
  import kr_pkg::*;
#(
    parameter int unsigned JOBS  = 8,
    parameter int unsigned JOB_W = 3
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     seq_rx_start,
    // Only the tag and slot of a start are checked
    // verilator lint_off UNUSEDSIGNAL
    input rx_cmd_t                                  seq_rx_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                     sched_seq_cpl_valid,
    input logic                                     seq_sched_cpl_ready,
    input rd_cpl_t                                  sched_seq_cpl,
    input logic                                     sched_seq_data_valid,
    input logic                                     seq_sched_data_ready,
    input logic    [        AXIS_W-1:0]             sched_seq_data,
    input logic                                     sched_seq_data_last,
    input logic                                     sched_ldpc_start,
    input logic                                     ldpc_sched_busy,
    input logic                                     sched_ilv_ldpc_export,
    input logic                                     sched_ilv_gdet_start,
    input logic                                     ldpc_sched_hd_valid,
    input logic    [          JOBS-1:0]             holds_slot,
    input logic    [          JOBS-1:0]             is_idle,
    input logic    [          JOBS-1:0][       3:0] job_state,
    input logic    [          JOBS-1:0][SLOT_W-1:0] job_slot,
    input logic    [          JOBS-1:0][RBUF_W-1:0] job_rbuf,
    input logic    [          JOBS-1:0][       2:0] job_remain,
    input logic    [         JOB_W-1:0]             dec_job,
    input logic    [         JOB_W-1:0]             det_job,
    input logic    [RESULT_BUFFERS-1:0][       2:0] rbuf_state,
    input logic                                     seq_sched_data_req,
    input logic    [        RBUF_W-1:0]             seq_sched_data_rbuf,
    input logic                                     bind_now,
    input logic    [        RBUF_W-1:0]             bind_rbuf,
    input logic                                     rbuf_filling,
    input logic    [        RBUF_W-1:0]             rbuf_fill,
    input logic                                     rbuf_check_start,
    input logic                                     rbuf_check_busy,
    input logic    [        RBUF_W-1:0]             rbuf_check,
    input logic                                     rbuf_out_start,
    input logic                                     rbuf_out_busy,
    input logic    [        RBUF_W-1:0]             rbuf_out
);

  // State codes of the job and buffer records
  localparam logic [3:0] JOB_RX = 4'd1;
  localparam logic [3:0] JOB_DET = 4'd5;
  localparam logic [3:0] JOB_LAST_LOAD = 4'd6;
  localparam logic [3:0] JOB_HARD = 4'd8;
  localparam logic [3:0] JOB_CHECK = 4'd9;
  localparam logic [3:0] JOB_CPL = 4'd10;
  localparam logic [2:0] BUF_FREE = 3'd0;
  localparam logic [2:0] BUF_FILL = 3'd1;
  localparam logic [2:0] BUF_CHECK = 3'd3;
  localparam logic [2:0] BUF_HELD = 3'd5;
  localparam logic [2:0] BUF_OUT = 3'd6;

  // Slot owners
  logic [SLOTS-1:0][JOBS-1:0] slot_owner;

  always_comb begin
    slot_owner = '0;
    for (int j = 0; j < JOBS; j++) begin
      if (holds_slot[j]) begin
        slot_owner[job_slot[j]][j] = 1'b1;
      end
    end
  end

  // Assertions sample the same reset that the design uses asynchronously
  // verilator lint_off SYNCASYNCNET
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_owner[s]));
  end
  // verilator lint_on SYNCASYNCNET

  a_start_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_rx_start |-> (slot_owner[seq_rx_cmd.slot] == '0) && (is_idle != '0));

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

  // Engines
  a_decoder_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sched_ldpc_start |-> !ldpc_sched_busy);
  a_last_round_no_export :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_ldpc_start && (job_state[dec_job] == JOB_LAST_LOAD) |-> !sched_ilv_ldpc_export);
  a_pass_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_ilv_gdet_start |-> job_state[det_job] == JOB_DET);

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

  a_bind_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      bind_now |-> rbuf_state[bind_rbuf] == BUF_FREE);
  a_bind_on_beat :
  assert property (@(posedge clk) disable iff (!rst_n) bind_now |-> ldpc_sched_hd_valid);

  // Only jobs that really bound a buffer count, so the check is on HARD and CHECK
  for (genvar b = 0; b < RESULT_BUFFERS; b++) begin : g_rbuf
    logic [JOBS-1:0] bound_jobs;

    always_comb begin
      for (int j = 0; j < JOBS; j++) begin
        bound_jobs[j] = rbuf_owner[b][j] && (job_state[j] != JOB_CPL);
      end
    end

    a_one_binding :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bound_jobs));
    a_bound_not_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        (bound_jobs != '0) |-> rbuf_state[b] != BUF_FREE);
  end

  // Result-buffer users: the hard-decision writer, the checker and the output
  // reader. Each works on one buffer, in the state that belongs to it, and no
  // two of them share a buffer.
  logic check_active;
  logic out_active;

  assign check_active = rbuf_check_start || rbuf_check_busy;
  assign out_active   = rbuf_out_start || rbuf_out_busy;

  a_fill_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbuf_filling |-> rbuf_state[rbuf_fill] == BUF_FILL);
  a_check_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_active |-> rbuf_state[rbuf_check] == BUF_CHECK);
  a_out_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_active |-> rbuf_state[rbuf_out] == BUF_OUT);

  for (genvar b = 0; b < RESULT_BUFFERS; b++) begin : g_rbuf_user
    logic [2:0] users;

    assign users = {
      out_active && (rbuf_out == RBUF_W'(b)),
      check_active && (rbuf_check == RBUF_W'(b)),
      rbuf_filling && (rbuf_fill == RBUF_W'(b))
    };

    a_one_user :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(users));
  end

  a_data_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_sched_data_req |-> rbuf_state[seq_sched_data_rbuf] == BUF_HELD);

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

endmodule
