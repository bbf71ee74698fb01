// Reception tracking for the job records. Receptions end in the order they
// started, so the framer's decisions and the buffer's receive ends are matched
// to the oldest open reception through a short queue of job numbers. The
// erased samples of each sector are counted over its read record, which
// begins at the front end's first-word mark.
module kr_sched_rx
  import kr_pkg::*;
#(
    parameter  int unsigned JOBS  = 8,
    localparam int unsigned JOB_W = $clog2(JOBS)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             seq_rx_start,
    input  logic [JOB_W-1:0] alloc_job,
    input  logic             sync_sched_done,
    input  logic             ilv_sched_rx_done,
    input  logic             fe_eq_valid,
    input  logic             fe_eq_first,
    input  logic [LANES-1:0] fe_eq_erasure,
    output logic             decide_event,
    output logic [JOB_W-1:0] decide_job,
    output logic             rx_end_event,
    output logic [JOB_W-1:0] rx_end_job,
    output logic             erasure_end,
    output logic [JOB_W-1:0] erasure_job,
    output logic [     15:0] erasure_total
);

  localparam int unsigned RX_ORDER = 4;
  localparam int unsigned WORD_COUNT_W = $clog2(RECORD_WORDS);

  // Reception order
  logic [RX_ORDER-1:0][JOB_W-1:0] rx_order_q;
  logic [2:0] rx_push_q;
  logic [2:0] rx_decide_q;
  logic [2:0] rx_end_q;

  assign decide_event = sync_sched_done && (rx_decide_q != rx_push_q);
  assign rx_end_event = ilv_sched_rx_done && (rx_end_q != rx_push_q);
  assign decide_job   = rx_order_q[rx_decide_q[1:0]];
  assign rx_end_job   = rx_order_q[rx_end_q[1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_order_q  <= '0;
      rx_push_q   <= '0;
      rx_decide_q <= '0;
      rx_end_q    <= '0;
    end else begin
      if (seq_rx_start) begin
        rx_order_q[rx_push_q[1:0]] <= alloc_job;
        rx_push_q <= rx_push_q + 3'd1;
      end
      if (decide_event) begin
        rx_decide_q <= rx_decide_q + 3'd1;
      end
      if (rx_end_event) begin
        rx_end_q <= rx_end_q + 3'd1;
      end
    end
  end

  // Erased samples of the record being written. A start comes up to a dozen
  // cycles before its record's mark, while the previous record may still be
  // counted, so the new job waits in erasure_next_job_q until the mark.
  logic erasure_active_q;
  logic [WORD_COUNT_W-1:0] erasure_words_q;
  logic [15:0] erasure_sum_q;
  logic [JOB_W-1:0] erasure_job_q;
  logic [JOB_W-1:0] erasure_next_job_q;
  logic [3:0] erasure_word;

  always_comb begin
    erasure_word = '0;
    for (int i = 0; i < LANES; i++) begin
      erasure_word = erasure_word + 4'(fe_eq_erasure[i]);
    end
  end

  assign erasure_end = erasure_active_q && fe_eq_valid && !fe_eq_first &&
      (erasure_words_q == WORD_COUNT_W'(RECORD_WORDS - 1));
  assign erasure_job = erasure_job_q;
  assign erasure_total = erasure_sum_q + 16'(erasure_word);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erasure_next_job_q <= '0;
    end else if (seq_rx_start) begin
      erasure_next_job_q <= alloc_job;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erasure_active_q <= 1'b0;
      erasure_words_q  <= '0;
      erasure_sum_q    <= '0;
      erasure_job_q    <= '0;
    end else if (fe_eq_first) begin
      erasure_active_q <= 1'b1;
      erasure_words_q  <= WORD_COUNT_W'(1);
      erasure_sum_q    <= 16'(erasure_word);
      erasure_job_q    <= erasure_next_job_q;
    end else if (erasure_active_q && fe_eq_valid) begin
      erasure_words_q <= erasure_words_q + WORD_COUNT_W'(1);
      erasure_sum_q   <= erasure_sum_q + 16'(erasure_word);
      if (erasure_end) begin
        erasure_active_q <= 1'b0;
      end
    end
  end

endmodule
