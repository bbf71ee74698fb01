// Timing recovery assertions
module kr_tr_checker
  import kr_pkg::*;
#(
    parameter int unsigned KICK_WAIT  = 35,
    parameter int unsigned FREQ_LIMIT = 10240,
    parameter int unsigned FE_LATENCY = 12
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic [              PI_W-1:0]                      pi_code,
    input logic                                               loop_freeze,
    input logic                                               fit_hot,
    input logic                                               fit_update,
    input logic                                               tr_seq_freq_valid,
    input logic [       ZONE_FREQ_W-1:0]                      tr_seq_freq,
    input logic [       ZONE_FREQ_W-1:0]                      integrator,
    input logic                                               pull_in,
    input logic                                               kick,
    input logic                                               error_used,
    input logic                                               seq_rx_start,
    input logic                                               seq_rx_replay,
    input logic [       TARGET_TAPS-1:0][       TARGET_W-1:0] seq_rx_target,
    input logic                                               fe_eq_valid,
    input logic                                               fe_eq_first,
    input logic                                               viterbi_valid,
    input logic [       TARGET_TAPS-1:0][       TARGET_W-1:0] mm_taps,
    input logic [(1 << TARGET_TAPS)-1:0][VITERBI_IDEAL_W-1:0] mm_table,
    input logic [       TARGET_TAPS-1:0][       TARGET_W-1:0] adapt_target,
    input logic                                               tr_adapt_valid
);

  localparam logic [PI_W-1:0] SLEW_LIMIT = 16;

  // At most 16 codes a cycle, counting the wrap from 127 to 0 as one step
  property slew_limited;
    @(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> (PI_W'(pi_code - $past(
        pi_code
    )) <= SLEW_LIMIT || PI_W'(pi_code - $past(
        pi_code
    )) >= PI_W'(-SLEW_LIMIT));
  endproperty

  // The code holds while idle and during a replay
  property held_when_frozen;
    @(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) && $past(
        loop_freeze
    ) |-> $stable(
        pi_code
    );
  endproperty

  assert property (slew_limited)
  else $error("pi_code moved by more than %0d codes", SLEW_LIMIT);
  assert property (held_when_frozen)
  else $error("pi_code moved while the loop was frozen");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pi_code))
  else $error("pi_code unknown");

  // No acquisition update from a hot word, or from one whose next word is hot
  assert property (@(posedge clk) disable iff (!rst_n) fit_hot |-> !fit_update)
  else $error("acquisition update from a hot word");

  // A kick comes only in a fallback pull-in, and the errors of the words
  // sampled before it took effect are not used
  assert property (@(posedge clk) disable iff (!rst_n) kick |-> pull_in)
  else $error("half-bit kick outside a fallback pull-in");
  assert property (@(posedge clk) disable iff (!rst_n) kick |=> !error_used [* KICK_WAIT])
  else $error("an error used within %0d cycles of a kick", KICK_WAIT);

  // Records. A record's first word comes at least three cycles after its
  // start, which the front end's latency gives, and the start's target must
  // stay in place until that word has reached the ideal-sample table, which a
  // read gate of a whole sector gives.
  typedef logic [TARGET_TAPS-1:0][TARGET_W-1:0] target_t;

  logic waiting_q;
  target_t loaded_q;
  target_t record_q;
  logic [VITERBI_LATENCY-1:0] word_first_q;
  target_t [VITERBI_LATENCY-1:0] word_target_q;
  logic old_words_q;
  logic mm_table_right;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q     <= 1'b0;
      loaded_q      <= '0;
      record_q      <= '0;
      word_first_q  <= '0;
      word_target_q <= '0;
      old_words_q   <= 1'b0;
    end else begin
      if (seq_rx_start) begin
        waiting_q <= 1'b1;
        loaded_q  <= seq_rx_target;
      end else if (fe_eq_valid && fe_eq_first) begin
        waiting_q <= 1'b0;
      end
      if (fe_eq_valid && fe_eq_first) record_q <= loaded_q;
      word_first_q  <= {word_first_q[VITERBI_LATENCY-2:0], fe_eq_valid && fe_eq_first};
      word_target_q <= {word_target_q[VITERBI_LATENCY-2:0], fe_eq_first ? loaded_q : record_q};
      if (seq_rx_start) old_words_q <= 1'b1;
      else if (word_first_q[VITERBI_LATENCY-1]) old_words_q <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) fe_eq_first |-> fe_eq_valid && waiting_q)
  else $error("a first word with no start before it");

  assert property (@(posedge clk) disable iff (!rst_n) seq_rx_start |-> !waiting_q)
  else $error("a start before the last start's first word");

  assert property (@(posedge clk) disable iff (!rst_n) seq_rx_start |=> !fe_eq_first [* 2])
  else $error("a first word within two cycles of its start");

  assert property (@(posedge clk) disable iff (!rst_n)
    fe_eq_first |=> !seq_rx_start [* VITERBI_LATENCY])
  else $error("a start within %0d cycles of a first word", VITERBI_LATENCY);

  // Every word leaves the Viterbi detector on its own record's target, into
  // an ideal-sample table and an adaptation error target of that record
  always_comb begin
    mm_table_right = 1'b1;
    for (int unsigned h = 0; h < (1 << TARGET_TAPS); h++) begin
      if (mm_table[h] != target_ideal(word_target_q[VITERBI_LATENCY-1], TARGET_TAPS'(h))) begin
        mm_table_right = 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) viterbi_valid |-> mm_table_right &&
      adapt_target == word_target_q[VITERBI_LATENCY-1] &&
      $past(
      mm_taps
  ) == word_target_q[VITERBI_LATENCY-1])
  else $error("a word's ideal samples or error on another record's target");

  // No word of the last record leaves on the adaptation port after a start
  assert property (@(posedge clk) disable iff (!rst_n) tr_adapt_valid |-> !$past(
      old_words_q
  ) || $past(
      word_first_q[VITERBI_LATENCY-1]
  ))
  else $error("a word of the last record left on the adaptation port after a start");

  // One write-back pulse per read
  assert property (@(posedge clk) disable iff (!rst_n) tr_seq_freq_valid |=> !tr_seq_freq_valid)
  else $error("zone frequency written back twice");

  // Never a write-back of an integrator at its limit
  assert property (@(posedge clk) disable iff (!rst_n)
    tr_seq_freq_valid |-> signed'(tr_seq_freq) != ZONE_FREQ_W'(FREQ_LIMIT) &&
        signed'(tr_seq_freq) != -signed'(ZONE_FREQ_W'(FREQ_LIMIT)))
  else $error("zone frequency written back at the integrator limit");

  // The write-back comes in the cycle after the record's end, the cycle in
  // which the record's last word is on adc_sample, and carries the
  // integrator of that cycle, or never comes. We find the end from the front
  // end's mark of the record's first word, which reaches us FE_LATENCY cycles
  // after that word, rather than from the gate as the unit does.
  localparam int unsigned MARK_COUNT_W = $clog2(RECORD_WORDS);
  localparam int unsigned MARK_TO_END = RECORD_WORDS - 1 - FE_LATENCY;

  logic start_replay_q;
  logic read_record_q;
  logic [MARK_COUNT_W-1:0] mark_count_q;
  logic record_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_replay_q <= 1'b0;
      read_record_q  <= 1'b0;
      mark_count_q   <= '1;
    end else begin
      if (seq_rx_start) start_replay_q <= seq_rx_replay;
      if (fe_eq_valid && fe_eq_first) begin
        read_record_q <= !start_replay_q;
        mark_count_q  <= MARK_COUNT_W'(1);
      end else if (mark_count_q != '1) begin
        mark_count_q <= mark_count_q + 1'b1;
      end
    end
  end

  assign record_end = read_record_q && mark_count_q == MARK_COUNT_W'(MARK_TO_END);

  assert property (@(posedge clk) disable iff (!rst_n) tr_seq_freq_valid |-> $past(
      record_end
  ) && tr_seq_freq == $past(
      integrator
  ))
  else $error("zone frequency written back off the end of a read's record");

endmodule
