// Cover points of the test plan in the scheduler's job records: deadline
// outcomes, the rules that free a slot and the use of both decoders
module kr_cover_sched #(
    parameter int unsigned JOBS     = 8,
    parameter int unsigned DECODERS = 2
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [    JOBS-1:0][3:0] state,
    input logic [    JOBS-1:0]      expire,
    input logic [DECODERS-1:0]      dec_live,
    // state codes of the job records
    input logic [         3:0]      job_rx,
    input logic [         3:0]      job_wait_dec,
    input logic [         3:0]      job_dec,
    input logic [         3:0]      job_wait_det,
    input logic [         3:0]      job_det,
    input logic [         3:0]      job_last_load,
    input logic [         3:0]      job_last,
    input logic [         3:0]      job_hard,
    input logic [         3:0]      job_check,
    input logic [         3:0]      job_cpl
);

  logic [JOBS-1:0][3:0] state_q;
  logic [JOBS-1:0] expired_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= '0;
      expired_q <= '0;
    end else begin
      state_q <= state;
      for (int j = 0; j < JOBS; j++) begin
        if (state[j] != job_rx) begin
          expired_q[j] <= 1'b0;
        end else if (expire[j]) begin
          expired_q[j] <= 1'b1;
        end
      end
    end
  end

  // Deadline outcomes and slot releases, one flag per job
  logic [JOBS-1:0] deadline_decoder_round;
  logic [JOBS-1:0] deadline_global_pass;
  logic [JOBS-1:0] deadline_waiting;
  logic [JOBS-1:0] deadline_receiving;
  logic [JOBS-1:0] deadline_after_last_round;
  logic [JOBS-1:0] free_last_round;
  logic [JOBS-1:0] free_converged;
  logic [JOBS-1:0] free_sync_lost;
  logic [JOBS-1:0] free_deadline;

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      deadline_decoder_round[j] = expire[j] && (state[j] == job_dec || state[j] == job_last_load);
      deadline_global_pass[j] = expire[j] && state[j] == job_det;
      deadline_waiting[j] = expire[j] && (state[j] == job_wait_dec || state[j] == job_wait_det);
      deadline_receiving[j] = expire[j] && state[j] == job_rx;
      deadline_after_last_round[j] = expire[j] &&
          (state[j] == job_last || state[j] == job_hard || state[j] == job_check || state[j] == job_cpl);
      free_last_round[j] = state_q[j] == job_last_load && state[j] == job_last;
      free_converged[j] = (state_q[j] == job_dec || state_q[j] == job_last_load) && state[j] == job_hard;
      free_sync_lost[j] = state_q[j] == job_rx && state[j] == job_cpl && !expired_q[j];
      free_deadline[j] = state[j] == job_cpl && state_q[j] != job_cpl && state_q[j] != job_check &&
          state_q[j] != job_last && (state_q[j] != job_rx || expired_q[j]);
    end
  end

  c_deadline_decoder_round :
  cover property (@(posedge clk) disable iff (!rst_n) |deadline_decoder_round);
  c_deadline_global_pass :
  cover property (@(posedge clk) disable iff (!rst_n) |deadline_global_pass);
  c_deadline_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) |deadline_waiting);
  c_deadline_receiving :
  cover property (@(posedge clk) disable iff (!rst_n) |deadline_receiving);
  c_deadline_after_last_round :
  cover property (@(posedge clk) disable iff (!rst_n) |deadline_after_last_round);
  c_free_last_round :
  cover property (@(posedge clk) disable iff (!rst_n) |free_last_round);
  c_free_converged :
  cover property (@(posedge clk) disable iff (!rst_n) |free_converged);
  c_free_sync_lost :
  cover property (@(posedge clk) disable iff (!rst_n) |free_sync_lost);
  c_free_deadline :
  cover property (@(posedge clk) disable iff (!rst_n) |free_deadline);

  // Decoder use
  c_decoder_last_live :
  cover property (@(posedge clk) disable iff (!rst_n) dec_live[DECODERS-1]);
  c_decoders_all_live :
  cover property (@(posedge clk) disable iff (!rst_n) &dec_live);

endmodule
