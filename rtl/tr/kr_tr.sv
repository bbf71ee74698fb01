// Timing recovery: zero-phase start, Mueller-Muller tracking loop and PI code
//
// Each ADC word is correlated with the period-4 preamble and its phase
// measured, from a table for the first words and against the fit's own
// prediction after them. A fit of the preamble phases sets the PI code and the
// loop frequency word by word, and past the preamble the second-order loop
// tracks on the Mueller-Muller error of the equalized samples against the
// windowed Viterbi's decisions.
module kr_tr
  import kr_pkg::*;
#(
    parameter int unsigned FE_LATENCY = 12,
    parameter int unsigned PI_LATENCY = 6,
    parameter int unsigned FREQ_LIMIT = 10240
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic     [      LANES-1:0][ADC_W-1:0] adc_sample,
    input  logic                                  read_gate,
    input  logic                                  seq_rx_start,
    // verilator lint_off UNUSEDSIGNAL
    // Only the replay flag, the target and the timing fields are ours
    input  rx_cmd_t                               seq_rx_cmd,
    input  profile_t                              seq_rx_profile,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [ZONE_FREQ_W-1:0]            seq_rx_freq,
    input  logic                                  seq_rx_freq_known,
    input  logic                                  fe_eq_valid,
    input  logic                                  fe_eq_first,
    input  logic     [      LANES-1:0][ EQ_W-1:0] fe_eq_sample,
    input  logic                                  fe_ta_flag,
    output logic     [       PI_W-1:0]            pi_code,
    output logic                                  tr_seq_freq_valid,
    output logic     [ZONE_FREQ_W-1:0]            tr_seq_freq,
    output logic                                  tr_adapt_valid,
    output logic     [      LANES-1:0]            tr_adapt_decision,
    output logic     [      LANES-1:0][ EQ_W-1:0] tr_adapt_error
);

  localparam int unsigned BLOCK_WORDS_W = 6;
  localparam int unsigned LANE_COUNT_W = $clog2(LANES + 1);
  localparam int unsigned BLOCK_COUNT_W = BLOCK_WORDS_W + LANE_COUNT_W;
  localparam int unsigned LOCK_LIMIT = 32;
  localparam int unsigned KICK_LIMIT = 24;
  localparam int unsigned KICK_ERROR_CODES = 8;
  localparam int unsigned USED_W = 13;
  localparam int unsigned THRESHOLD_W = USED_W + 1;
  localparam int unsigned DOUBLINGS_W = 4;
  localparam logic signed [EQ_W-1:0] LARGE_ERROR = 32;
  localparam int unsigned PD_W = 10;
  localparam int unsigned ERROR_SUM_W = PD_W + BLOCK_WORDS_W + 1;
  localparam logic signed [ERROR_SUM_W-1:0] KICK_ERROR_SUM = ERROR_SUM_W'(
      KICK_ERROR_CODES * 4 << BLOCK_WORDS_W
  );
  localparam int unsigned PD_LATENCY = VITERBI_LATENCY + 3;
  localparam int unsigned TRK_DELAY = PI_LATENCY + FE_LATENCY + PD_LATENCY + 1;
  localparam int unsigned KICK_WAIT = TRK_DELAY + 1;
  localparam int unsigned KICK_WAIT_W = $clog2(KICK_WAIT + 1);
  localparam int unsigned HISTORY = TARGET_TAPS - 1;
  localparam int unsigned RECORD_COUNT_W = $clog2(RECORD_WORDS);

  typedef struct packed {
    logic [3:0]  acq_kp_shift;
    logic [3:0]  acq_ki_shift;
    logic [11:0] acq_bits;
    logic [3:0]  trk_kp_shift;
    logic [3:0]  trk_ki_shift;
    logic [11:0] fallback_bits;
  } timing_profile_t;

  timing_profile_t timing_q;
  logic read_gate_q;
  logic read_gate_rise;
  logic loop_sync;
  logic loop_freeze;
  logic loop_run;
  logic loop_track;
  logic use_track_gains;
  logic word_hot;
  logic next_hot;
  logic [14:0] word_phase;
  logic word_strong;
  logic ref_valid;
  logic [PI_W+1:0] ref_code;
  logic [PI_W+1:0] code_lookup;
  logic [PI_W+1:0] code_table;
  logic recip_load;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the checker alone
  logic fit_hot;
  logic fit_update;
  // verilator lint_on UNUSEDSIGNAL
  logic phase_load;
  logic [20:0] phase_target;
  logic phase_choose;
  logic integ_load;
  logic signed [23:0] integ_value;
  logic receiving;
  logic [3:0] kp_shift;
  logic [3:0] ki_shift;
  logic [TARGET_TAPS-1:0][TARGET_W-1:0] target_q;
  logic target_load_q;
  logic [VITERBI_LATENCY-1:0][LANES-1:0][EQ_W-1:0] sample_line_q;
  logic [VITERBI_LATENCY-1:0] flag_line_q;
  logic [VITERBI_LATENCY-1:0] first_line_q;
  logic first_out;
  logic viterbi_valid;
  logic [LANES-1:0] viterbi_decision;
  logic [TARGET_TAPS-2:0] viterbi_history;
  logic word_valid;
  logic word_flag;
  // verilator lint_off UNUSEDSIGNAL
  // The port takes its decisions from our own copy, which is reset
  logic [LANES-1:0] word_decision;
  // verilator lint_on UNUSEDSIGNAL
  logic [LANES-1:0][EQ_W-1:0] word_error;
  logic old_words_q;
  logic new_word;
  logic [TARGET_TAPS-1:0][TARGET_W-1:0] adapt_target_q;
  logic [LANES-1:0] adapt_decision_q;
  logic [HISTORY+LANES-1:0] adapt_bits;
  logic [HISTORY-1:0][TARGET_TAPS-1:0] adapt_pattern;
  logic [HISTORY-1:0][EQ_W-1:0] adapt_error_q;
  logic mm_valid;
  logic mm_flag;
  logic signed [PD_W-1:0] mm_error;
  logic pd_valid;
  logic signed [PD_W-1:0] pd_error;
  logic zone_known_q;
  logic signed [ZONE_FREQ_W-1:0] zone_integ_q;
  logic signed [ZONE_FREQ_W-1:0] integrator;
  logic integ_at_limit;
  logic record_end;
  logic estimate_lost;
  logic pull_in;
  logic fell_back_q;
  logic scheduled;
  logic error_used;
  logic [USED_W-1:0] used_q;
  logic [THRESHOLD_W-1:0] threshold_q;
  logic [THRESHOLD_W:0] threshold_next;
  logic [DOUBLINGS_W-1:0] doublings_q;
  logic [DOUBLINGS_W:0] doublings;
  logic [THRESHOLD_W-1:0] step_words;
  logic threshold_reached;
  logic [DOUBLINGS_W:0] schedule_kp_shift;
  logic [DOUBLINGS_W+1:0] schedule_ki_shift;
  logic block_end;
  logic block_end_q;
  logic block_crowded_q;
  logic signed [ERROR_SUM_W-1:0] error_sum_q;
  logic signed [ERROR_SUM_W-1:0] error_sum;
  logic kick;
  logic kicked_q;
  logic [KICK_WAIT_W-1:0] kick_wait_q;
  logic [LANE_COUNT_W-1:0] large_errors;
  logic monitor_word;
  logic [BLOCK_WORDS_W-1:0] monitor_words_q;
  logic [BLOCK_COUNT_W-1:0] monitor_count_q;
  logic monitor_tripped_q;
  logic lock_broken;
  logic lock_held_q;

  // Profile fields for this sector
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_q <= '0;
    end else if (seq_rx_start) begin
      timing_q.acq_kp_shift  <= seq_rx_profile.acq_kp_shift;
      timing_q.acq_ki_shift  <= seq_rx_profile.acq_ki_shift;
      timing_q.acq_bits      <= seq_rx_profile.acq_bits;
      timing_q.trk_kp_shift  <= seq_rx_profile.trk_kp_shift;
      timing_q.trk_ki_shift  <= seq_rx_profile.trk_ki_shift;
      timing_q.fallback_bits <= seq_rx_profile.fallback_bits;
    end
  end

  // Zone frequency for this read, the fallback's start when the preamble
  // estimate is lost. A replay neither takes it nor writes it back.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zone_known_q <= 1'b0;
      zone_integ_q <= '0;
    end else if (seq_rx_start) begin
      zone_known_q <= seq_rx_freq_known && !seq_rx_cmd.replay;
      zone_integ_q <= signed'(seq_rx_freq);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_gate_q <= 1'b0;
    end else begin
      read_gate_q <= read_gate;
    end
  end

  assign read_gate_rise = read_gate && !read_gate_q;

  // Preamble phase of the raw words, and the fit that it feeds
  kr_tr_phase u_phase (
      .clk           (clk),
      .rst_n         (rst_n),
      .adc_sample    (adc_sample),
      .seq_rx_start  (seq_rx_start),
      .read_gate_rise(read_gate_rise),
      .ta_threshold  (seq_rx_profile.ta_threshold),
      .acq_detect    ((ADC_W + 3)'(seq_rx_profile.acq_detect)),
      .ref_valid     (ref_valid),
      .ref_code      (ref_code),
      .code_lookup   (code_lookup),
      .code_table    (code_table),
      .recip_load    (recip_load),
      .word_phase    (word_phase),
      .word_strong   (word_strong),
      .word_hot      (word_hot),
      .next_hot      (next_hot)
  );

  assign fit_hot = word_hot | next_hot;

  kr_tr_acq #(
      .PI_LATENCY (PI_LATENCY),
      .TRK_LATENCY(FE_LATENCY + PD_LATENCY)
  ) u_acq (
      .clk             (clk),
      .rst_n           (rst_n),
      .read_gate       (read_gate),
      .seq_rx_start    (seq_rx_start),
      .seq_rx_replay   (seq_rx_cmd.replay),
      .fallback_bits   (timing_q.fallback_bits),
      .zone_start_known(seq_rx_freq_known && !seq_rx_cmd.replay),
      .zone_start_integ(signed'(seq_rx_freq)),
      .zone_known      (zone_known_q),
      .zone_integ      (zone_integ_q),
      .error_used      (error_used),
      .word_phase      (word_phase),
      .word_strong     (word_strong),
      .word_hot        (word_hot),
      .next_hot        (next_hot),
      .ref_valid       (ref_valid),
      .ref_code        (ref_code),
      .recip_load      (recip_load),
      .fit_update      (fit_update),
      .loop_sync       (loop_sync),
      .loop_freeze     (loop_freeze),
      .loop_run        (loop_run),
      .loop_track      (loop_track),
      .use_track_gains (use_track_gains),
      .phase_load      (phase_load),
      .phase_target    (phase_target),
      .phase_choose    (phase_choose),
      .integ_load      (integ_load),
      .integ_value     (integ_value),
      .receiving       (receiving),
      .estimate_lost   (estimate_lost),
      .pull_in         (pull_in)
  );

  // Gain schedule. The shifts grow by one and two each time the count of
  // used errors reaches step (2^k - 1), with the step the acquisition length
  // in words. The next threshold is twice the last plus one step, and the
  // threshold just reached counts at once.
  assign step_words = THRESHOLD_W'(timing_q.acq_bits >> 3);
  assign threshold_next = {threshold_q, 1'b0} + (THRESHOLD_W + 1)'(step_words);
  assign threshold_reached = THRESHOLD_W'(used_q) >= threshold_q && doublings_q != '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q      <= '0;
      threshold_q <= '0;
      doublings_q <= '0;
    end else if (!use_track_gains) begin
      used_q      <= '0;
      threshold_q <= step_words;
      doublings_q <= '0;
    end else begin
      if (error_used && used_q != '1) used_q <= used_q + 1'b1;
      if (threshold_reached) begin
        doublings_q <= doublings_q + 1'b1;
        threshold_q <= threshold_next[THRESHOLD_W] ? '1 : threshold_next[THRESHOLD_W-1:0];
      end
    end
  end

  assign doublings = (DOUBLINGS_W + 1)'(doublings_q) + (DOUBLINGS_W + 1)'(threshold_reached);
  assign schedule_kp_shift = (DOUBLINGS_W + 1)'(timing_q.acq_kp_shift) + doublings;
  assign schedule_ki_shift = (DOUBLINGS_W + 2)'(timing_q.acq_ki_shift) +
      (DOUBLINGS_W + 2)'({doublings, 1'b0});

  // Loop gains. A cold read follows the schedule, and a read with the zone
  // frequency known tracks with the tracking shifts from its first error. A
  // fallback pulls in the phase alone with the pull-in Kp shift and the
  // tracking Ki shift, then tracks with no schedule.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fell_back_q <= 1'b0;
    end else if (loop_sync) begin
      fell_back_q <= 1'b0;
    end else if (pull_in) begin
      fell_back_q <= 1'b1;
    end
  end

  assign scheduled = !fell_back_q && !zone_known_q && step_words != '0;

  always_comb begin
    kp_shift = timing_q.acq_kp_shift;
    ki_shift = timing_q.acq_ki_shift;
    if (pull_in) begin
      ki_shift = timing_q.trk_ki_shift;
    end else if (use_track_gains) begin
      kp_shift = timing_q.trk_kp_shift;
      ki_shift = timing_q.trk_ki_shift;
      if (scheduled && schedule_kp_shift < (DOUBLINGS_W + 1)'(timing_q.trk_kp_shift)) begin
        kp_shift = schedule_kp_shift[3:0];
      end
      if (scheduled && schedule_ki_shift < (DOUBLINGS_W + 2)'(timing_q.trk_ki_shift)) begin
        ki_shift = schedule_ki_shift[3:0];
      end
    end
  end

  // Target of the decisions. It travels with the words through the Viterbi
  // stages, the ideal-sample table and the adaptation error, which take a
  // record's target when its first word (fe_eq_first) reaches them. Words of
  // the last record still in flight finish on their own target.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_q      <= '0;
      target_load_q <= 1'b0;
    end else begin
      if (seq_rx_start) target_q <= seq_rx_profile.target;
      target_load_q <= seq_rx_start;
    end
  end

  // Decisions. The samples and flags wait beside the Viterbi window.
  kr_tr_viterbi u_viterbi (
      .clk         (clk),
      .rst_n       (rst_n),
      .target_load (target_load_q),
      .target      (target_q),
      .in_valid    (fe_eq_valid),
      .in_first    (fe_eq_first),
      .in_sample   (fe_eq_sample),
      .out_valid   (viterbi_valid),
      .out_decision(viterbi_decision),
      .out_history (viterbi_history)
  );

  always_ff @(posedge clk) begin
    sample_line_q <= {sample_line_q[VITERBI_LATENCY-2:0], fe_eq_sample};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_line_q  <= '0;
      first_line_q <= '0;
    end else begin
      flag_line_q  <= {flag_line_q[VITERBI_LATENCY-2:0], fe_eq_valid && fe_ta_flag};
      first_line_q <= {first_line_q[VITERBI_LATENCY-2:0], fe_eq_valid && fe_eq_first};
    end
  end

  assign first_out = first_line_q[VITERBI_LATENCY-1];

  kr_tr_mm #(
      .PD_W(PD_W)
  ) u_mm (
      .clk          (clk),
      .rst_n        (rst_n),
      .tap_load     (first_line_q[VITERBI_LATENCY-3]),
      .table_load   (first_line_q[VITERBI_LATENCY-2]),
      .target       (target_q),
      .in_valid     (viterbi_valid),
      .in_flag      (flag_line_q[VITERBI_LATENCY-1]),
      .early_sample (sample_line_q[VITERBI_LATENCY-2]),
      .in_sample    (sample_line_q[VITERBI_LATENCY-1]),
      .in_decision  (viterbi_decision),
      .in_history   (viterbi_history),
      .word_valid   (word_valid),
      .word_flag    (word_flag),
      .word_decision(word_decision),
      .word_error   (word_error),
      .pd_valid     (mm_valid),
      .pd_flag      (mm_flag),
      .pd_error     (mm_error)
  );

  // Phase error source. After a kick the errors of words sampled before the
  // moved code took effect are dropped, or the loop would undo the move.
  assign error_used = loop_track && mm_valid && !mm_flag && kick_wait_q == '0;

  assign pd_valid   = error_used;

  assign pd_error   = mm_error;

  kr_tr_loop #(
      .PD_W      (PD_W),
      .PI_LATENCY(PI_LATENCY),
      .TRK_DELAY (TRK_DELAY),
      .FREQ_LIMIT(FREQ_LIMIT)
  ) u_loop (
      .clk           (clk),
      .rst_n         (rst_n),
      .loop_sync     (loop_sync),
      .loop_freeze   (loop_freeze),
      .loop_run      (loop_run),
      .kp_shift      (kp_shift),
      .ki_shift      (ki_shift),
      .pd_valid      (pd_valid),
      .pd_error      (pd_error),
      .phase_load    (phase_load),
      .phase_target  (phase_target),
      .phase_choose  (phase_choose),
      .kick          (kick),
      .integ_load    (integ_load),
      .integ_value   (integ_value),
      .integrator    (integrator),
      .integ_at_limit(integ_at_limit),
      .code_lookup   (code_lookup),
      .code_table    (code_table),
      .pi_code       (pi_code)
  );

  // Lock monitor. Once tracking uses the Mueller-Muller error we count, in
  // blocks of 64 used words, the samples whose decision error is 32 or more.
  // A block with more than 32 of them trips the monitor for the read.
  always_comb begin
    large_errors = '0;
    for (int unsigned i = 0; i < LANES; i++) begin
      if (signed'(word_error[i]) >= LARGE_ERROR || signed'(word_error[i]) <= -LARGE_ERROR) begin
        large_errors = large_errors + 1'b1;
      end
    end
  end

  assign monitor_word = loop_track && word_valid && !word_flag && kick_wait_q == '0;
  assign block_end = monitor_word && monitor_words_q == '1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      monitor_words_q   <= '0;
      monitor_count_q   <= '0;
      monitor_tripped_q <= 1'b0;
    end else if (loop_sync) begin
      monitor_words_q   <= '0;
      monitor_count_q   <= '0;
      monitor_tripped_q <= 1'b0;
    end else if (monitor_word) begin
      monitor_words_q <= monitor_words_q + 1'b1;
      if (block_end) begin
        monitor_count_q <= '0;
        if (monitor_count_q + BLOCK_COUNT_W'(large_errors) > BLOCK_COUNT_W'(LOCK_LIMIT)) begin
          monitor_tripped_q <= 1'b1;
        end
      end else begin
        monitor_count_q <= monitor_count_q + BLOCK_COUNT_W'(large_errors);
      end
    end
  end

  // Kick out of the false lock point. The first block of a fallback pull-in
  // with more than 24 large errors and a mean Mueller-Muller error under 8
  // codes moves the accumulator by half a bit, once a read. From near half a
  // bit the Mueller-Muller error has a false lock point about 0.42 T off the
  // bit centre, where the errors average to zero, while a pull-in under way
  // keeps their sign. The error of a block's last word comes a cycle after
  // its decisions, so the kick is judged a cycle after the block ends.
  assign error_sum = error_sum_q + (error_used ? ERROR_SUM_W'(pd_error) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_end_q     <= 1'b0;
      block_crowded_q <= 1'b0;
      error_sum_q     <= '0;
    end else if (loop_sync) begin
      block_end_q     <= 1'b0;
      block_crowded_q <= 1'b0;
      error_sum_q     <= '0;
    end else begin
      block_end_q <= block_end;
      if (block_end) begin
        block_crowded_q <= monitor_count_q + BLOCK_COUNT_W'(large_errors) >
            BLOCK_COUNT_W'(KICK_LIMIT);
      end
      error_sum_q <= block_end_q ? '0 : error_sum;
    end
  end

  // The mean is in quarter codes over 64 words, so the bound is on the sum
  assign kick = pull_in && !kicked_q && block_end_q && block_crowded_q &&
      error_sum < KICK_ERROR_SUM && error_sum > -KICK_ERROR_SUM;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kicked_q    <= 1'b0;
      kick_wait_q <= '0;
    end else if (loop_sync) begin
      kicked_q    <= 1'b0;
      kick_wait_q <= '0;
    end else if (kick) begin
      kicked_q    <= 1'b1;
      kick_wait_q <= KICK_WAIT_W'(KICK_WAIT);
    end else if (kick_wait_q != '0) begin
      kick_wait_q <= kick_wait_q - 1'b1;
    end
  end

  // Record words from the gate's first word. The record ends in the cycle
  // in which its last word is on adc_sample, which is where a gate of exactly
  // the record's length is seen low.
  logic [RECORD_COUNT_W-1:0] record_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_count_q <= '1;
    end else if (read_gate_rise) begin
      record_count_q <= '0;
    end else if (record_count_q != '1) begin
      record_count_q <= record_count_q + 1'b1;
    end
  end

  assign record_end  = record_count_q == RECORD_COUNT_W'(RECORD_WORDS - 1);

  // Frequency write-back. A read whose estimate was never lost to an
  // asperity and whose monitor never tripped writes its integrator to the
  // zone's register at the end of its record, unless the integrator sits at
  // its limit there. A cold fit at the offset limit often takes the
  // integrator to the limit for a while before the loop pulls it back, and
  // such a read is still a good source for the zone. The loop keeps running
  // while the gate stays high past the record, on media that is not the
  // sector's, so nothing is written after the record's end, and a read whose
  // gate falls before it writes nothing.
  assign lock_broken = estimate_lost || monitor_tripped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_held_q <= 1'b0;
      tr_seq_freq_valid <= 1'b0;
      tr_seq_freq <= '0;
    end else begin
      if (loop_sync) lock_held_q <= 1'b1;
      else if (lock_broken || record_end) lock_held_q <= 1'b0;
      tr_seq_freq_valid <= record_end && use_track_gains && lock_held_q && !lock_broken &&
          !integ_at_limit;
      if (record_end) tr_seq_freq <= integrator;
    end
  end

  // Words of the last record that leave after a start are dropped from the
  // adaptation port, up to the new record's first word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_words_q <= 1'b0;
    end else if (seq_rx_start) begin
      old_words_q <= 1'b1;
    end else if (first_out) begin
      old_words_q <= 1'b0;
    end
  end

  assign new_word = !seq_rx_start && (!old_words_q || first_out);

  // Adaptation outputs, held off while an asperity is flagged
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_adapt_valid <= 1'b0;
    end else begin
      tr_adapt_valid <= viterbi_valid && !flag_line_q[VITERBI_LATENCY-1] && receiving && new_word;
    end
  end

  // Adaptation error of the first four lanes. The four bits before a word
  // are taken from the last word on the port, not from the word's own
  // window, so that the adaptation unit forms the same error from the
  // decisions it receives. The last four lanes need no earlier bit.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_target_q <= '0;
    end else if (first_line_q[VITERBI_LATENCY-2]) begin
      adapt_target_q <= target_q;
    end
  end

  assign adapt_bits = {viterbi_decision, adapt_decision_q[LANES-1:LANES-HISTORY]};

  always_comb begin
    for (int unsigned i = 0; i < HISTORY; i++) begin
      for (int unsigned m = 0; m < TARGET_TAPS; m++) adapt_pattern[i][m] = adapt_bits[HISTORY+i-m];
    end
  end

  // The history starts from zero at each record, and the words of the last
  // record that leave after the start do not reach it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_decision_q <= '0;
    end else if (seq_rx_start) begin
      adapt_decision_q <= '0;
    end else if (viterbi_valid && new_word) begin
      adapt_decision_q <= viterbi_decision;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_error_q <= '0;
    end else if (viterbi_valid) begin
      for (int unsigned i = 0; i < HISTORY; i++) begin
        adapt_error_q[i] <= slicer_error(sample_line_q[VITERBI_LATENCY-1][i],
                                         target_ideal(adapt_target_q, adapt_pattern[i]));
      end
    end
  end

  assign tr_adapt_decision = adapt_decision_q;
  assign tr_adapt_error    = {word_error[LANES-1:HISTORY], adapt_error_q};

endmodule
