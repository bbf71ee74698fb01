// Round control of one decoder. It arms the decoder for the job that the
// records grant it, follows the load and the done of the round, and aborts the
// round at the job's deadline pulse unless the round is past its last load or
// is writing hard decisions. After an abort it waits for the decoder to drain.
module kr_sched_dec
  import kr_pkg::*;
#(
    parameter  int unsigned JOBS  = 8,
    localparam int unsigned JOB_W = $clog2(JOBS)
) (
    input  logic              clk,
    input  logic              rst_n,
    // grant from the job records
    input  logic              grant,
    input  logic [  JOBS-1:0] grant_job,
    input  logic [ JOB_W-1:0] grant_index,
    input  logic              grant_last,
    input  logic [SLOT_W-1:0] grant_slot,
    input  logic [       2:0] grant_local_iters,
    input  logic [LFSR_W-1:0] grant_seed,
    input  logic [ TAG_W-1:0] grant_tag,
    // job states, one bit per job
    input  logic [  JOBS-1:0] expire,
    input  logic [  JOBS-1:0] job_in_dec,
    input  logic [  JOBS-1:0] job_in_last_load,
    input  logic [  JOBS-1:0] job_in_hard,
    // decoder
    output logic              sched_ldpc_start,
    output logic [       2:0] sched_ldpc_local_iters,
    output logic              sched_ldpc_abort,
    output logic [SLOT_W-1:0] sched_ilv_ldpc_slot,
    output logic              sched_ilv_ldpc_export,
    input  logic              ldpc_sched_busy,
    input  logic              ldpc_ilv_load_req,
    input  logic              ldpc_sched_done,
    input  logic              ldpc_sched_hd_valid,
    // engine state and round events
    output logic              idle,
    output logic              live,
    output logic [  JOBS-1:0] job,
    output logic [ JOB_W-1:0] job_index,
    output logic [LFSR_W-1:0] seed,
    output logic [ TAG_W-1:0] tag,
    output logic              hard_first,
    output logic              round_done,
    output logic              load_end
);

  typedef enum logic [1:0] {
    DEC_IDLE,
    DEC_ARM,
    DEC_RUN,
    DEC_DRAIN
  } dec_state_e;

  dec_state_e state_q;
  logic [JOBS-1:0] job_q;
  logic live_q;
  logic [1:0] drain_count_q;
  logic load_req_q;

  // State of the job on this decoder
  logic job_expire;
  logic job_dec;
  logic job_last_load;
  logic job_hard;
  logic abort;

  assign job_expire = |(job_q & expire);
  assign job_dec = |(job_q & job_in_dec);
  assign job_last_load = |(job_q & job_in_last_load);
  assign job_hard = |(job_q & job_in_hard);

  assign hard_first = ldpc_sched_hd_valid && live_q && !job_hard;
  assign round_done = ldpc_sched_done && (state_q == DEC_RUN);
  assign load_end = load_req_q && !ldpc_ilv_load_req && (state_q == DEC_RUN);
  assign abort = (state_q == DEC_RUN) && job_expire && !hard_first && !round_done &&
      (job_dec || (job_last_load && !load_end));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q                <= DEC_IDLE;
      job_q                  <= '0;
      job_index              <= '0;
      live_q                 <= 1'b0;
      drain_count_q          <= '0;
      load_req_q             <= 1'b0;
      sched_ldpc_start       <= 1'b0;
      sched_ldpc_abort       <= 1'b0;
      sched_ldpc_local_iters <= '0;
      sched_ilv_ldpc_slot    <= '0;
      sched_ilv_ldpc_export  <= 1'b0;
      seed                   <= '0;
      tag                    <= '0;
    end else begin
      load_req_q       <= ldpc_ilv_load_req;
      sched_ldpc_start <= 1'b0;
      sched_ldpc_abort <= 1'b0;
      unique case (state_q)
        DEC_IDLE: begin
          if (grant) begin
            state_q                <= DEC_ARM;
            job_q                  <= grant_job;
            job_index              <= grant_index;
            live_q                 <= 1'b1;
            sched_ilv_ldpc_slot    <= grant_slot;
            sched_ilv_ldpc_export  <= !grant_last;
            sched_ldpc_local_iters <= grant_local_iters;
            seed                   <= grant_seed;
            tag                    <= grant_tag;
          end
        end
        DEC_ARM: begin
          if (job_expire) begin
            state_q <= DEC_IDLE;
            live_q  <= 1'b0;
          end else begin
            state_q          <= DEC_RUN;
            sched_ldpc_start <= 1'b1;
          end
        end
        DEC_RUN: begin
          if (ldpc_sched_done) begin
            state_q <= DEC_IDLE;
            live_q  <= 1'b0;
          end else if (abort) begin
            state_q          <= DEC_DRAIN;
            live_q           <= 1'b0;
            drain_count_q    <= '0;
            sched_ldpc_abort <= 1'b1;
          end
        end
        DEC_DRAIN: begin
          if (drain_count_q != 2'd3) begin
            drain_count_q <= drain_count_q + 2'd1;
          end
          if ((drain_count_q >= 2'd2) && !ldpc_sched_busy) begin
            state_q <= DEC_IDLE;
          end
        end
        default: state_q <= DEC_IDLE;
      endcase
    end
  end

  assign idle = (state_q == DEC_IDLE);
  assign live = live_q;
  assign job  = job_q;

endmodule
