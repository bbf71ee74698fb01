// Global detector bank engine. It starts the granted job's pass, aborts it
// at the job's deadline pulse, and keeps the pass until the interleave buffer
// ends it, aborted or not. Two passes can be in flight, in the buffer's two
// pass contexts taken in turn, and the next one starts as soon as the buffer
// has fed the bank the last one's record.
module kr_sched_bank
  import kr_pkg::*;
#(
    parameter int unsigned JOBS = 8
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   sector_pulse,
    // pick of the job records
    input  logic                                   pick_valid,
    input  logic [         JOBS-1:0]               pick_job,
    input  logic [       SLOT_W-1:0]               pick_slot,
    input  logic [  TARGET_TAPS-1:0][TARGET_W-1:0] pick_target,
    input  logic [              7:0]               pick_llr_scale,
    input  logic [         JOBS-1:0]               expire,
    // interleave buffer and bank
    input  logic                                   ilv_sched_gdet_ready,
    input  logic [GLOBAL_PASSES-1:0]               ilv_sched_gdet_done,
    output logic                                   sched_ilv_gdet_start,
    output logic [       SLOT_W-1:0]               sched_ilv_gdet_slot,
    output logic [GLOBAL_PASSES-1:0]               sched_ilv_gdet_abort,
    output logic [  TARGET_TAPS-1:0][TARGET_W-1:0] sched_gdet_target,
    output logic [              7:0]               sched_gdet_llr_scale,
    // engine events
    output logic                                   grant,
    output logic [         JOBS-1:0]               pass_done
);

  // Passes in flight. The start register is checked as well as the buffer's
  // ready, because the ready falls only in the cycle after the start.
  logic [GLOBAL_PASSES-1:0] busy_q;
  logic [GLOBAL_PASSES-1:0] live_q;
  logic [GLOBAL_PASSES-1:0][JOBS-1:0] job_q;
  logic [GLOBAL_PASS_W-1:0] next_q;
  logic [GLOBAL_PASSES-1:0] done;
  logic [GLOBAL_PASSES-1:0] abort;
  logic [GLOBAL_PASSES-1:0] finished;

  assign grant = !busy_q[next_q] && ilv_sched_gdet_ready && !sched_ilv_gdet_start && pick_valid &&
      !sector_pulse;

  always_comb begin
    pass_done = '0;
    for (int p = 0; p < GLOBAL_PASSES; p++) begin
      done[p] = busy_q[p] && ilv_sched_gdet_done[p];
      abort[p] = busy_q[p] && live_q[p] && |(job_q[p] & expire) && !ilv_sched_gdet_done[p];
      finished[p] = done[p] && live_q[p];
      pass_done = pass_done | (finished[p] ? job_q[p] : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q               <= '0;
      live_q               <= '0;
      job_q                <= '0;
      next_q               <= '0;
      sched_ilv_gdet_start <= 1'b0;
      sched_ilv_gdet_abort <= '0;
      sched_ilv_gdet_slot  <= '0;
      sched_gdet_target    <= '0;
      sched_gdet_llr_scale <= '0;
    end else begin
      sched_ilv_gdet_start <= 1'b0;
      sched_ilv_gdet_abort <= '0;
      if (grant) begin
        next_q               <= next_q + 1'b1;
        sched_ilv_gdet_start <= 1'b1;
        sched_ilv_gdet_slot  <= pick_slot;
        sched_gdet_target    <= pick_target;
        sched_gdet_llr_scale <= pick_llr_scale;
      end
      for (int p = 0; p < GLOBAL_PASSES; p++) begin
        if (grant && (next_q == GLOBAL_PASS_W'(p))) begin
          busy_q[p] <= 1'b1;
          live_q[p] <= 1'b1;
          job_q[p]  <= pick_job;
        end else if (done[p]) begin
          busy_q[p] <= 1'b0;
          live_q[p] <= 1'b0;
        end else if (abort[p]) begin
          live_q[p]               <= 1'b0;
          sched_ilv_gdet_abort[p] <= 1'b1;
        end
      end
    end
  end

endmodule
