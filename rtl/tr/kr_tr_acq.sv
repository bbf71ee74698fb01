// Acquisition control: start word, preamble fit and loop modes
//
// From the read gate we look for the first cool word whose preamble
// correlation is strong enough. Its coarse table phase loads the first step
// at once, and the first five words, four of them rotated by the start word's
// reference, then enter an alpha-beta fit of phase and drift together over
// two cycles, so that the fit keeps pace with the words. The fit runs on
// to 22 words with gains from a table, and every fitted word loads the
// accumulator with its extrapolated target and the integrator with its drift.
// The fit also gives the phase module its prediction of each word a cycle
// ahead. The loop then coasts and tracks from the Mueller-Muller error of the
// word 24 past the start word. A read with no start word, or with a fit ended
// early by an asperity, falls back and pulls in on data.
module kr_tr_acq
  import kr_pkg::*;
  import kr_tr_table_pkg::*;
#(
    parameter int unsigned PI_LATENCY  = 6,
    parameter int unsigned TRK_LATENCY = 27
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  read_gate,
    input  logic                                  seq_rx_start,
    input  logic                                  seq_rx_replay,
    input  logic        [             11:0]       fallback_bits,
    input  logic                                  zone_start_known,
    input  logic signed [  ZONE_FREQ_W-1:0]       zone_start_integ,
    input  logic                                  zone_known,
    input  logic signed [  ZONE_FREQ_W-1:0]       zone_integ,
    input  logic                                  error_used,
    input  logic        [         PI_W+1:0]       table_phase,
    input  logic        [             14:0]       word_phase,
    input  logic        [         PI_W+1:0]       code_lookup,
    input  logic        [ROTATED_WORDS-1:0][14:0] batch_delta,
    input  logic                                  word_strong,
    input  logic                                  word_hot,
    input  logic                                  next_hot,
    output logic        [         PI_W+1:0]       ref_code,
    output logic        [         PI_W+1:0]       ref_theta,
    output logic                                  recip_load,
    output logic                                  fit_update,
    output logic                                  loop_sync,
    output logic                                  loop_freeze,
    output logic                                  loop_run,
    output logic                                  loop_track,
    output logic                                  use_track_gains,
    output logic                                  phase_load,
    output logic        [             20:0]       phase_target,
    output logic                                  phase_choose,
    output logic                                  integ_load,
    output logic signed [             23:0]       integ_value,
    output logic                                  receiving,
    output logic                                  track_end,
    output logic                                  estimate_lost,
    output logic                                  pull_in
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SEARCH,
    ST_FIT,
    ST_COAST,
    ST_LOST,
    ST_FALLBACK,
    ST_TRACK,
    ST_REPLAY
  } state_e;

  localparam int unsigned COUNT_W = 10;
  localparam int unsigned FRACTION = 12;
  localparam int unsigned PHASE_W = PI_W + 2 + FRACTION;
  localparam int unsigned FREQ_W = ZONE_FREQ_W;
  localparam int unsigned RESIDUAL_W = 15;
  localparam int unsigned MEASURE_W = 15;
  localparam int unsigned BATCH_W = MEASURE_W + WEIGHT_W + 6 + 3;
  localparam int unsigned START_W = FREQ_W + START_WEIGHT_W;
  localparam int unsigned BATCH_SUM_W = (BATCH_W > START_W ? BATCH_W : START_W) + 1;
  localparam int unsigned SUM_W = PHASE_W + 4;
  localparam int unsigned FREQ_SUM_W = FREQ_W + 4;
  localparam int unsigned FIT_W = 5;
  localparam int unsigned FIT_LATENCY = 2;
  localparam int unsigned AHEAD = FIT_LATENCY + 2 + PI_LATENCY + 1;
  localparam int unsigned ROTATION_FIRST = 4;
  localparam int unsigned CODE_W = PI_W + 2;
  localparam logic [CODE_W-1:0] CENTRE_CODES = CODE_W'(64);
  localparam logic [COUNT_W-1:0] START_LIMIT = 10;
  localparam logic [FIT_W-1:0] FIT_WORDS = FIT_W'(GAIN_COUNT - 1);
  localparam logic [FIT_W-1:0] FIT_KEEP_WORDS = 8;
  localparam logic [FIT_W-1:0] PARTIAL_COUNT = FIT_W'(ROTATED_WORDS - 1);
  localparam int unsigned HALF_STATE = 1 << (FRACTION - 1);
  localparam int unsigned HALF_REFERENCE = 1 << (2 * FRACTION - 1);
  localparam logic [FIT_W-1:0] BATCH_COUNT = FIT_W'(BATCH_WORDS - 1);
  localparam logic [COUNT_W-1:0] TRACK_AFTER = 24;

  state_e state_q;
  state_e state_d;
  logic freeze_q;
  logic run_q;
  logic gate_q;
  logic gate_rise;
  logic [COUNT_W-1:0] gate_count_q;
  logic [COUNT_W-1:0] fit_word;
  logic [COUNT_W-1:0] start_word_q;
  logic [COUNT_W-1:0] track_cycle;
  logic [COUNT_W-1:0] fallback_count_q;
  logic [COUNT_W-1:0] fallback_words;
  logic [FIT_W-1:0] count_q;
  logic [FIT_W-1:0] count_d;
  logic [FIT_W-1:0] gain_index;
  logic searching;
  logic start_found;
  logic fit_active;
  logic clean;
  logic fit_ended;
  logic fit_over;
  logic search_over;
  logic lost_entry;
  logic signed [FREQ_W-1:0] zone_start;
  logic [CODE_W-1:0] zone_three_q;
  logic [PHASE_W-1:0] predict_q;
  logic signed [FREQ_W-1:0] freq_q;
  logic [PHASE_W-1:0] target_q;
  logic [PHASE_W-1:0] predict_d;
  logic signed [FREQ_W-1:0] freq_d;
  logic [PHASE_W-1:0] target_d;
  logic [PHASE_W-1:0] batch_predict;
  logic signed [FREQ_W-1:0] batch_freq;
  logic [PHASE_W-1:0] batch_target;
  logic [PI_W + 2-1:0] reference_q;
  logic signed [FREQ_W-1:0] zone_first_q;
  logic signed [9:0][START_W-1:0] start_known_q;
  // Prediction, drift and target sums of the first four words
  logic signed [2:0][BATCH_SUM_W-1:0] partial_known_q;
  logic signed [2:0][BATCH_SUM_W-1:0] partial_cold_q;
  // The state after the first four words, kept for a fit that ends there
  logic signed [2:0][BATCH_SUM_W-1:0] short_known_q;
  logic signed [2:0][BATCH_SUM_W-1:0] short_cold_q;
  logic [PHASE_W-1:0] short_predict;
  logic signed [FREQ_W-1:0] short_freq;
  logic [PHASE_W-1:0] short_target;
  logic short_word;
  logic signed [2:0][BATCH_SUM_W-1:0] three_known_q;
  logic signed [2:0][BATCH_SUM_W-1:0] three_cold_q;
  logic [1:0] three_load_q;
  logic short_load_q;
  logic [ROTATED_WORDS-1:0][MEASURE_W-1:0] held_delta_q;
  logic [CODE_W-1:0] reference_known_q;
  logic [CODE_W-1:0] reference_cold_q;
  logic [CODE_W-1:0] reference_step_q;
  logic first_word;
  logic partial_word;
  logic batch_word;
  logic fit_word_update;
  // verilator lint_off UNUSEDSIGNAL
  // Rounded to whole codes, and to 1/64 codes for the residual
  logic [PHASE_W-1:0] residual_full;
  logic [PHASE_W-1:0] predicted;
  logic [PHASE_W-1:0] lookup;
  // verilator lint_on UNUSEDSIGNAL
  logic [CODE_W-1:0] early;
  logic [CODE_W-1:0] first_four;
  logic signed [RESIDUAL_W-1:0] residual;
  logic [ALPHA_W-1:0] predict_gain;
  logic [BETA_W-1:0] beta;
  logic [GAMMA_W-1:0] gamma;
  logic load_q;
  logic choose_q;
  logic lost_load_q;
  logic signed [FREQ_W-1:0] lost_integ_q;

  assign gate_rise      = read_gate & !gate_q;
  assign fallback_words = COUNT_W'(fallback_bits >> 3);

  // Word counters. The word on adc_sample is word gate_count_q, and its
  // phase reaches the fit FIT_LATENCY cycles later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q           <= 1'b0;
      gate_count_q     <= '1;
      fallback_count_q <= '0;
    end else begin
      gate_q <= read_gate;
      if (gate_rise) gate_count_q <= '0;
      else if (gate_count_q != '1) gate_count_q <= gate_count_q + 1'b1;
      if (state_q != ST_FALLBACK) fallback_count_q <= '0;
      else if (error_used && fallback_count_q != '1) fallback_count_q <= fallback_count_q + 1'b1;
    end
  end

  assign fit_word = gate_count_q - COUNT_W'(FIT_LATENCY);
  assign track_cycle = start_word_q + TRACK_AFTER + COUNT_W'(TRK_LATENCY - 1);

  // Start word and fit. A word is fitted only when it and the next word are
  // not hot, and the first word that is not ends the fit.
  assign searching = state_q == ST_SEARCH && gate_count_q >= COUNT_W'(FIT_LATENCY);
  assign start_found = searching && fit_word < START_LIMIT && word_strong && !word_hot;
  assign search_over = searching && fit_word >= START_LIMIT - 1'b1 && !start_found;
  assign fit_active = start_found || state_q == ST_FIT;
  assign clean = !word_hot && !next_hot;
  assign fit_update = fit_active && clean;
  assign fit_ended = fit_active && !clean;
  assign fit_over = fit_update && count_q == FIT_WORDS;

  // Counts 1 and 2 wait for the first rotated words, count 3 sums the
  // first four words, count 4 adds the fifth and loads the state, and the
  // fit proper runs from count 5
  assign first_word = fit_update && count_q == '0;
  assign partial_word = fit_update && count_q == PARTIAL_COUNT;
  assign batch_word = fit_update && count_q == BATCH_COUNT;
  // A fit that ends at the fifth word keeps the first four
  assign short_word = fit_ended && count_q == BATCH_COUNT;
  assign fit_word_update = fit_update && count_q > BATCH_COUNT;

  // Gains of the next count, looked up a cycle ahead
  assign count_d = fit_update ? count_q + 1'b1 : seq_rx_start ? '0 : count_q;
  assign gain_index = count_d <= BATCH_COUNT ? '0 : count_d > FIT_WORDS ?
      FIT_W'(GAIN_COUNT - 1 - BATCH_WORDS) : count_d - FIT_W'(BATCH_WORDS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      predict_gain <= '0;
      beta         <= '0;
      gamma        <= '0;
    end else begin
      predict_gain <= zone_known ? PREDICT_KNOWN[gain_index] : PREDICT_COLD[gain_index];
      beta         <= zone_known ? '0 : BETA_COLD[gain_index];
      gamma        <= zone_known ? GAMMA_W'(PREDICT_KNOWN[gain_index]) : GAMMA_COLD[gain_index];
    end
  end

  // Fit update in 1/4096 codes. The state is the prediction of the next
  // word's phase (phase plus drift), the drift and the target, carried as the
  // extrapolation of phase and drift to the word that the resulting code
  // moves, so that no multiply follows the gain products. Each product is
  // rounded half up to 1/4096 codes.
  assign residual_full = {word_phase, 6'd0} - predict_q;
  assign residual = residual_full[PHASE_W-1:6];

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // The sums are taken modulo the turn, and the products fit the sums
    logic signed [SUM_W-1:0] predict_product;
    logic signed [SUM_W-1:0] beta_product;
    logic signed [SUM_W-1:0] gamma_product;
    logic signed [SUM_W-1:0] predict_sum;
    logic signed [SUM_W-1:0] target_sum;
    logic signed [FREQ_SUM_W-1:0] freq_sum;
    // verilator lint_on UNUSEDSIGNAL
    predict_product = SUM_W'(residual) * SUM_W'(signed'({1'b0, predict_gain}));
    beta_product = SUM_W'(residual) * SUM_W'(signed'({1'b0, beta}));
    gamma_product = SUM_W'(residual) * SUM_W'(signed'({1'b0, gamma}));
    predict_sum = (SUM_W'(predict_q) <<< 4) + (SUM_W'(freq_q) <<< 4) + predict_product + SUM_W'(8);
    target_sum = (SUM_W'(target_q) <<< 4) - (SUM_W'(freq_q) <<< 4) - gamma_product + SUM_W'(7);
    freq_sum = (FREQ_SUM_W'(freq_q) <<< 4) + FREQ_SUM_W'(beta_product) + FREQ_SUM_W'(8);
    predict_d = predict_sum[PHASE_W+3:4];
    freq_d = FREQ_W'(freq_sum >>> 4);
    target_d = target_sum[PHASE_W+3:4];
  end

  // First five words, relative to the start word's reference, each weighted
  // sum rounded half up to 1/4096 codes once. The first four, rotated by
  // that reference, are summed in one cycle and the fifth is added in the
  // next. The weights are constants, so both sets are summed and the zone's
  // set is chosen after the sums.
  // verilator lint_off UNUSEDSIGNAL
  // Only the whole codes of the reference are kept
  function automatic logic [CODE_W-1:0] reference_step(input logic [BATCH_SUM_W-1:0] sum);
    return sum[2*FRACTION+:CODE_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic signed [BATCH_SUM_W-1:0] weighted(
      input logic [ROTATED_WORDS-1:0][MEASURE_W-1:0] delta,
      input logic signed [WEIGHT_W-1:0] weight[ROTATED_WORDS],
      input logic signed [START_W-1:0] start, input int unsigned round);
    logic signed [BATCH_SUM_W-1:0] sum;
    sum = BATCH_SUM_W'(start) + BATCH_SUM_W'(round);
    for (int unsigned j = 0; j < ROTATED_WORDS; j++) begin
      sum += (BATCH_SUM_W'(signed'(delta[j])) * BATCH_SUM_W'(weight[j])) <<< 6;
    end
    return sum;
  endfunction

  // Both sets are registered, so that the zone's choice follows the
  // registers and the constant products stay apart
  always_ff @(posedge clk) begin
    if (partial_word) begin
      partial_known_q[0] <= weighted(
          batch_delta, PREDICT_WEIGHT_KNOWN, start_known_q[0], HALF_STATE
      );
      partial_known_q[1] <= weighted(batch_delta, FREQ_WEIGHT_KNOWN, start_known_q[1], HALF_STATE);
      partial_known_q[2] <= weighted(
          batch_delta, TARGET_WEIGHT_KNOWN, start_known_q[2], HALF_STATE
      );
      partial_cold_q[0] <= weighted(batch_delta, PREDICT_WEIGHT_COLD, START_W'(0), HALF_STATE);
      partial_cold_q[1] <= weighted(batch_delta, FREQ_WEIGHT_COLD, START_W'(0), HALF_STATE);
      partial_cold_q[2] <= weighted(batch_delta, TARGET_WEIGHT_COLD, START_W'(0), HALF_STATE);
      reference_known_q <= reference_step(
          weighted(batch_delta, REFERENCE_WEIGHT_KNOWN, start_known_q[3], HALF_REFERENCE)
      );
      reference_cold_q <= reference_step(
          weighted(batch_delta, REFERENCE_WEIGHT_COLD, START_W'(0), HALF_REFERENCE)
      );
    end
  end

  assign reference_step_q = zone_known ? reference_known_q : reference_cold_q;

  // The states after the first three and four words, for a fit that ends
  // at count 3 or 4. The deltas are held from count 3, and both states are
  // summed from them in the next cycles, off the first sums' cycle, because a
  // fit that ends early only falls back.
  always_ff @(posedge clk) begin
    if (state_q == ST_FIT && count_q == PARTIAL_COUNT) held_delta_q <= batch_delta;
    three_known_q[0] <= weighted(
        held_delta_q, THREE_PREDICT_WEIGHT_KNOWN, start_known_q[7], HALF_STATE
    );
    three_known_q[1] <= weighted(
        held_delta_q, THREE_FREQ_WEIGHT_KNOWN, start_known_q[8], HALF_STATE
    );
    three_known_q[2] <= weighted(
        held_delta_q, THREE_TARGET_WEIGHT_KNOWN, start_known_q[9], HALF_STATE
    );
    three_cold_q[0] <= weighted(held_delta_q, THREE_PREDICT_WEIGHT_COLD, START_W'(0), HALF_STATE);
    three_cold_q[1] <= weighted(held_delta_q, THREE_FREQ_WEIGHT_COLD, START_W'(0), HALF_STATE);
    three_cold_q[2] <= weighted(held_delta_q, THREE_TARGET_WEIGHT_COLD, START_W'(0), HALF_STATE);
    short_known_q[0] <= weighted(
        held_delta_q, SHORT_PREDICT_WEIGHT_KNOWN, start_known_q[4], HALF_STATE
    );
    short_known_q[1] <= weighted(
        held_delta_q, SHORT_FREQ_WEIGHT_KNOWN, start_known_q[5], HALF_STATE
    );
    short_known_q[2] <= weighted(
        held_delta_q, SHORT_TARGET_WEIGHT_KNOWN, start_known_q[6], HALF_STATE
    );
    short_cold_q[0] <= weighted(held_delta_q, SHORT_PREDICT_WEIGHT_COLD, START_W'(0), HALF_STATE);
    short_cold_q[1] <= weighted(held_delta_q, SHORT_FREQ_WEIGHT_COLD, START_W'(0), HALF_STATE);
    short_cold_q[2] <= weighted(held_delta_q, SHORT_TARGET_WEIGHT_COLD, START_W'(0), HALF_STATE);
  end

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // Taken modulo the turn
    logic signed [  MEASURE_W-1:0] last;
    logic signed [BATCH_SUM_W-1:0] predict_sum;
    logic signed [BATCH_SUM_W-1:0] freq_sum;
    logic signed [BATCH_SUM_W-1:0] target_sum;
    // verilator lint_on UNUSEDSIGNAL
    last = signed'(word_phase - {reference_q, 6'd0});
    if (zone_known) begin
      predict_sum = partial_known_q[0] + ((BATCH_SUM_W'(last) * BATCH_SUM_W'(LAST_PREDICT_WEIGHT_KNOWN)) <<< 6);
      freq_sum = partial_known_q[1] + ((BATCH_SUM_W'(last) * BATCH_SUM_W'(LAST_FREQ_WEIGHT_KNOWN)) <<< 6);
      target_sum = partial_known_q[2] + ((BATCH_SUM_W'(last) * BATCH_SUM_W'(LAST_TARGET_WEIGHT_KNOWN)) <<< 6);
    end else begin
      predict_sum = partial_cold_q[0] + ((BATCH_SUM_W'(last) * BATCH_SUM_W'(LAST_PREDICT_WEIGHT_COLD)) <<< 6);
      freq_sum = partial_cold_q[1] + ((BATCH_SUM_W'(last) * BATCH_SUM_W'(LAST_FREQ_WEIGHT_COLD)) <<< 6);
      target_sum = partial_cold_q[2] + ((BATCH_SUM_W'(last) * BATCH_SUM_W'(LAST_TARGET_WEIGHT_COLD)) <<< 6);
    end
    short_predict = {reference_q, FRACTION'(0)} + PHASE_W'((zone_known ? short_known_q[0]
        : short_cold_q[0]) >> FRACTION);
    short_freq = FREQ_W'((zone_known ? short_known_q[1] : short_cold_q[1]) >> FRACTION);
    short_target = PHASE_W'((zone_known ? short_known_q[2] : short_cold_q[2]) >> FRACTION) -
        {reference_q, FRACTION'(0)};
    batch_predict = {reference_q, FRACTION'(0)} + PHASE_W'(predict_sum >>> FRACTION);
    batch_freq = FREQ_W'(freq_sum >>> FRACTION);
    batch_target = PHASE_W'(target_sum >>> FRACTION) - {reference_q, FRACTION'(0)};
  end

  // Terms of f0 in the first five words' state. A cold read starts from a
  // zero f0, so only the known set has them. They are formed from the
  // registered start value, which settles well before the first words are
  // summed, and not from the start's inputs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zone_first_q  <= '0;
      start_known_q <= '0;
    end else begin
      if (seq_rx_start) zone_first_q <= zone_start;
      start_known_q[0] <= START_W'(zone_first_q) * START_W'(START_PREDICT_KNOWN);
      start_known_q[1] <= START_W'(zone_first_q) * START_W'(START_FREQ_KNOWN);
      start_known_q[2] <= START_W'(zone_first_q) * START_W'(START_TARGET_KNOWN);
      start_known_q[3] <= START_W'(zone_first_q) * START_W'(START_REFERENCE_KNOWN);
      start_known_q[4] <= START_W'(zone_first_q) * START_W'(START_SHORT_PREDICT_KNOWN);
      start_known_q[5] <= START_W'(zone_first_q) * START_W'(START_SHORT_FREQ_KNOWN);
      start_known_q[6] <= START_W'(zone_first_q) * START_W'(START_SHORT_TARGET_KNOWN);
      start_known_q[7] <= START_W'(zone_first_q) * START_W'(START_THREE_PREDICT_KNOWN);
      start_known_q[8] <= START_W'(zone_first_q) * START_W'(START_THREE_FREQ_KNOWN);
      start_known_q[9] <= START_W'(zone_first_q) * START_W'(START_THREE_TARGET_KNOWN);
    end
  end

  // Prediction for the word after the one on the port: the newest fitted
  // phase four words on, or, in the cycle that fits the start word, the start
  // word's own phase three words on
  assign zone_start = zone_start_known ? -FREQ_W'(zone_start_integ) : '0;
  // The table angle of the reference is the code that moves the word looked
  // up plus the bit centre, added inside the prediction's own sum
  assign predicted = predict_q + (PHASE_W'(freq_q) <<< 1) + PHASE_W'(freq_q) +
      PHASE_W'(1 << (FRACTION - 1));
  assign lookup = predict_q + (PHASE_W'(freq_q) <<< 1) + PHASE_W'(freq_q) +
      PHASE_W'(1 << (FRACTION - 1)) + {code_lookup + CENTRE_CODES, FRACTION'(0)};
  assign early = table_phase + zone_three_q;
  // While the fifth word is added, the fit holds the start's state, and the
  // reference comes from the first four words' sum instead
  assign first_four = reference_q + reference_step_q;

  always_comb begin
    if (state_q != ST_FIT) begin
      ref_code  = early;
      ref_theta = early + code_lookup + CENTRE_CODES;
    end else if (count_q == BATCH_COUNT) begin
      ref_code  = first_four;
      ref_theta = first_four + code_lookup + CENTRE_CODES;
    end else begin
      ref_code  = predicted[PHASE_W-1:FRACTION];
      ref_theta = lookup[PHASE_W-1:FRACTION];
    end
  end
  assign recip_load = start_found && clean;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_word_q <= '0;
      count_q      <= '0;
      predict_q    <= '0;
      freq_q       <= '0;
      target_q     <= '0;
      zone_three_q <= '0;
      reference_q  <= '0;
    end else begin
      if (seq_rx_start) begin
        start_word_q <= START_LIMIT;
        predict_q <= '0;
        freq_q <= zone_start;
        target_q <= -(PHASE_W'(zone_start) * PHASE_W'(AHEAD));
        zone_three_q    <= CODE_W'((PHASE_W'(zone_start) * PHASE_W'(ROTATION_FIRST - 1) +
            PHASE_W'(1 << (FRACTION - 1))) >> FRACTION);
      end
      if (start_found) begin
        start_word_q <= fit_word;
        reference_q  <= early;
      end
      count_q <= count_d;
      if (first_word) begin
        predict_q <= {table_phase, FRACTION'(0)} + PHASE_W'(freq_q);
        target_q  <= target_q - {table_phase, FRACTION'(0)};
      end else if (batch_word) begin
        predict_q <= batch_predict;
        freq_q    <= batch_freq;
        target_q  <= batch_target;
      end else if (short_load_q) begin
        predict_q <= short_predict;
        freq_q    <= short_freq;
        target_q  <= short_target;
      end else if (three_load_q[1]) begin
        predict_q <= {reference_q, FRACTION'(0)} + PHASE_W'((zone_known ? three_known_q[0]
            : three_cold_q[0]) >> FRACTION);
        freq_q <= FREQ_W'((zone_known ? three_known_q[1] : three_cold_q[1]) >> FRACTION);
        target_q <= PHASE_W'((zone_known ? three_known_q[2] : three_cold_q[2]) >> FRACTION) -
            {reference_q, FRACTION'(0)};
      end else if (fit_word_update) begin
        predict_q <= predict_d;
        freq_q    <= freq_d;
        target_q  <= target_d;
      end
    end
  end

  // Accumulator and integrator loads, a cycle after the fit. A fit that ends
  // with no word, or a read that knows its zone, starts the fallback from
  // the zone frequency, and a cold one keeps the fit's drift.
  assign lost_entry = state_q != ST_LOST && state_d == ST_LOST && (zone_known || count_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q       <= 1'b0;
      choose_q     <= 1'b0;
      three_load_q <= '0;
      short_load_q <= 1'b0;
      lost_load_q  <= 1'b0;
      lost_integ_q <= '0;
    end else begin
      load_q       <= (first_word || batch_word || short_load_q || three_load_q[1] ||
          fit_word_update) && !seq_rx_start;
      three_load_q <= {three_load_q[0], fit_ended && count_q == PARTIAL_COUNT && !seq_rx_start};
      short_load_q <= short_word && !seq_rx_start;
      choose_q <= count_q == '0 || count_q == BATCH_COUNT;
      lost_load_q <= lost_entry && !seq_rx_start;
      lost_integ_q <= zone_known ? FREQ_W'(zone_integ) : '0;
    end
  end

  assign phase_load   = load_q;
  assign phase_target = target_q;
  assign phase_choose = choose_q;
  assign integ_load   = load_q || lost_load_q;
  assign integ_value  = load_q ? -24'(freq_q) : 24'(lost_integ_q);

  // Modes
  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_SEARCH: begin
        if (start_found) state_d = clean ? ST_FIT : ST_LOST;
        else if (search_over) state_d = ST_LOST;
      end
      ST_FIT: begin
        if (fit_over) state_d = ST_COAST;
        else if (fit_ended) state_d = count_q > FIT_KEEP_WORDS ? ST_COAST : ST_LOST;
      end
      ST_COAST: begin
        if (gate_count_q >= track_cycle) state_d = ST_TRACK;
      end
      ST_LOST: begin
        if (gate_count_q >= track_cycle) state_d = ST_FALLBACK;
      end
      ST_FALLBACK: begin
        if (fallback_count_q >= fallback_words) state_d = ST_TRACK;
      end
      default: ;
    endcase
    if (state_q != ST_IDLE && state_q != ST_REPLAY && !read_gate) state_d = ST_IDLE;
    if (seq_rx_start) begin
      if (seq_rx_replay) state_d = ST_REPLAY;
      else state_d = ST_SEARCH;
    end
  end

  // The loop's modes come from flops of their own, because they select
  // every bit of its accumulator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= ST_IDLE;
      freeze_q <= 1'b1;
      run_q    <= 1'b0;
    end else begin
      state_q  <= state_d;
      freeze_q <= state_d == ST_IDLE || state_d == ST_REPLAY;
      run_q    <= state_d == ST_FALLBACK || state_d == ST_TRACK;
    end
  end

  assign loop_sync       = seq_rx_start & !seq_rx_replay;
  assign loop_freeze     = freeze_q;
  assign loop_run        = run_q;
  assign loop_track      = loop_run;
  assign use_track_gains = state_q == ST_TRACK;
  assign receiving       = state_q != ST_IDLE;
  assign track_end       = state_q == ST_TRACK && state_d == ST_IDLE;
  assign estimate_lost   = state_q == ST_LOST || state_q == ST_FALLBACK;
  assign pull_in         = state_q == ST_FALLBACK;

endmodule
