// Global detector bank engine. It starts the granted job's pass, aborts it
// at the job's deadline pulse, and counts the bank busy until the interleave
// buffer ends the pass, aborted or not. It also predicts whether a pass that
// started now would end before the next sector pulse, from the last period
// between two pulses and the length of the last pass that ran to its end.
module kr_sched_bank
  import kr_pkg::*;
#(
    parameter int unsigned JOBS = 8
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 sector_pulse,
    // pick of the job records
    input  logic                                 pick_valid,
    input  logic [       JOBS-1:0]               pick_job,
    input  logic [     SLOT_W-1:0]               pick_slot,
    input  logic [TARGET_TAPS-1:0][TARGET_W-1:0] pick_target,
    input  logic [            7:0]               pick_llr_scale,
    input  logic [       JOBS-1:0]               expire,
    // interleave buffer and bank
    input  logic                                 ilv_sched_gdet_done,
    output logic                                 sched_ilv_gdet_start,
    output logic [     SLOT_W-1:0]               sched_ilv_gdet_slot,
    output logic                                 sched_ilv_gdet_abort,
    output logic [TARGET_TAPS-1:0][TARGET_W-1:0] sched_gdet_target,
    output logic [            7:0]               sched_gdet_llr_scale,
    // engine events
    output logic                                 grant,
    output logic [       JOBS-1:0]               pass_done,
    output logic                                 pass_late
);

  // Sector period and pass timing. A pass that starts later in a job's last
  // period than the pass length and a last-round load before the pulse would
  // only be aborted at the deadline, and the bank would finish it on padding
  // all the same.
  localparam int unsigned PERIOD_W = 16;
  localparam logic [PERIOD_W:0] LAST_LOAD_MARGIN = 256;

  logic [PERIOD_W-1:0] since_pulse_q;
  logic [PERIOD_W-1:0] period_q;
  logic [1:0] pulses_seen_q;
  logic [PERIOD_W-1:0] pass_count_q;
  logic [PERIOD_W-1:0] pass_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_pulse_q <= '0;
      period_q      <= '0;
      pulses_seen_q <= '0;
      pass_late     <= 1'b0;
    end else begin
      if (sector_pulse) begin
        since_pulse_q <= '0;
        period_q      <= (since_pulse_q == '1) ? '1 : since_pulse_q + PERIOD_W'(1);
        if (pulses_seen_q != 2'd2) begin
          pulses_seen_q <= pulses_seen_q + 2'd1;
        end
      end else if (since_pulse_q != '1) begin
        since_pulse_q <= since_pulse_q + PERIOD_W'(1);
      end
      pass_late <= (pulses_seen_q == 2'd2) && (pass_cycles_q != '0) &&
          ({1'b0, since_pulse_q} + {1'b0, pass_cycles_q} + LAST_LOAD_MARGIN > {1'b0, period_q});
    end
  end

  // Pass in progress
  logic busy_q;
  logic live_q;
  logic [JOBS-1:0] job_q;
  logic done;
  logic abort;

  assign grant = !busy_q && pick_valid && !sector_pulse;
  assign done = busy_q && ilv_sched_gdet_done;
  assign abort = busy_q && live_q && |(job_q & expire) && !ilv_sched_gdet_done;
  assign pass_done = (done && live_q) ? job_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q               <= 1'b0;
      live_q               <= 1'b0;
      job_q                <= '0;
      sched_ilv_gdet_start <= 1'b0;
      sched_ilv_gdet_abort <= 1'b0;
      sched_ilv_gdet_slot  <= '0;
      sched_gdet_target    <= '0;
      sched_gdet_llr_scale <= '0;
    end else begin
      sched_ilv_gdet_start <= 1'b0;
      sched_ilv_gdet_abort <= 1'b0;
      if (grant) begin
        busy_q               <= 1'b1;
        live_q               <= 1'b1;
        job_q                <= pick_job;
        sched_ilv_gdet_start <= 1'b1;
        sched_ilv_gdet_slot  <= pick_slot;
        sched_gdet_target    <= pick_target;
        sched_gdet_llr_scale <= pick_llr_scale;
      end else if (done) begin
        busy_q <= 1'b0;
        live_q <= 1'b0;
      end else if (abort) begin
        live_q               <= 1'b0;
        sched_ilv_gdet_abort <= 1'b1;
      end
    end
  end

  // Length of the last pass that ran to its end, from grant to done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_count_q  <= '0;
      pass_cycles_q <= '0;
    end else begin
      if (grant) begin
        pass_count_q <= PERIOD_W'(1);
      end else if (busy_q && (pass_count_q != '1)) begin
        pass_count_q <= pass_count_q + PERIOD_W'(1);
      end
      if (done && live_q) begin
        pass_cycles_q <= pass_count_q;
      end
    end
  end

endmodule
