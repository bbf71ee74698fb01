// Acquisition control: start word, preamble fit and loop modes
//
// From the read gate we look for the first cool word whose preamble
// correlation is strong enough. It starts an alpha-beta fit of phase and
// drift over the next 22 words, with gains from a table, and every fitted
// word loads the accumulator with its extrapolated target and the integrator
// with its drift. The fit also gives the phase module its prediction of each
// word a cycle ahead. The loop then coasts and tracks from the Mueller-Muller
// error of the word 24 past the start word. A read with no start word, or with
// a fit ended early by an asperity, falls back and pulls in on data.
module kr_tr_acq
  import kr_pkg::*;
  import kr_tr_table_pkg::*;
#(
    parameter int unsigned PI_LATENCY  = 6,
    parameter int unsigned TRK_LATENCY = 27
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          read_gate,
    input  logic                          seq_rx_start,
    input  logic                          seq_rx_replay,
    input  logic        [           11:0] fallback_bits,
    input  logic                          zone_start_known,
    input  logic signed [ZONE_FREQ_W-1:0] zone_start_integ,
    input  logic                          zone_known,
    input  logic signed [ZONE_FREQ_W-1:0] zone_integ,
    input  logic                          error_used,
    input  logic        [           14:0] word_phase,
    input  logic                          word_strong,
    input  logic                          word_hot,
    input  logic                          next_hot,
    output logic                          ref_valid,
    output logic        [       PI_W+1:0] ref_code,
    output logic                          recip_load,
    output logic                          fit_update,
    output logic                          loop_sync,
    output logic                          loop_freeze,
    output logic                          loop_run,
    output logic                          loop_track,
    output logic                          use_track_gains,
    output logic                          phase_load,
    output logic        [           20:0] phase_target,
    output logic                          phase_choose,
    output logic                          integ_load,
    output logic signed [           23:0] integ_value,
    output logic                          receiving,
    output logic                          estimate_lost,
    output logic                          pull_in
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
  localparam int unsigned PRODUCT_W = RESIDUAL_W + GAIN_W + 1;
  localparam int unsigned SUM_W = PHASE_W + 4;
  localparam int unsigned FREQ_SUM_W = FREQ_W + 4;
  localparam int unsigned FIT_W = 5;
  localparam int unsigned FIT_LATENCY = 2;
  localparam int unsigned AHEAD = FIT_LATENCY + 2 + PI_LATENCY + 1;
  localparam int unsigned ROTATION_FIRST = 4;
  localparam logic [COUNT_W-1:0] START_LIMIT = 10;
  localparam logic [FIT_W-1:0] FIT_WORDS = FIT_W'(GAIN_COUNT - 1);
  localparam logic [FIT_W-1:0] FIT_KEEP_WORDS = 8;
  localparam logic [FIT_W-1:0] CHOOSE_WORDS = 2;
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
  logic [PHASE_W-1:0] zone_three_q;
  logic [PHASE_W-1:0] phase_q;
  logic signed [FREQ_W-1:0] freq_q;
  logic [PHASE_W-1:0] target_q;
  logic [PHASE_W-1:0] phase_d;
  logic signed [FREQ_W-1:0] freq_d;
  logic [PHASE_W-1:0] target_d;
  // verilator lint_off UNUSEDSIGNAL
  // Rounded to whole codes, and to 1/64 codes for the residual
  logic [PHASE_W-1:0] predicted;
  logic [PHASE_W-1:0] early;
  logic [PHASE_W-1:0] residual_full;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [RESIDUAL_W-1:0] residual;
  logic [GAIN_W-1:0] alpha;
  logic [GAIN_W-1:0] beta;
  logic [GAIN_W-1:0] gamma;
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

  assign fit_word    = gate_count_q - COUNT_W'(FIT_LATENCY);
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

  assign gain_index = count_q > FIT_WORDS ? FIT_WORDS : count_q;

  always_comb begin
    alpha = zone_known ? ALPHA_KNOWN[gain_index] : ALPHA_COLD[gain_index];
    beta  = zone_known ? '0 : BETA_COLD[gain_index];
    gamma = zone_known ? ALPHA_KNOWN[gain_index] : GAMMA_COLD[gain_index];
  end

  // Fit update in 1/4096 codes. The target is carried as the extrapolation of
  // phase and drift to the word that the resulting code moves, so that it
  // needs no multiply after the gain products. Each product is rounded half
  // up to 1/4096 codes.
  assign residual_full = {word_phase, 6'd0} - phase_q - PHASE_W'(freq_q);
  assign residual = residual_full[PHASE_W-1:6];

  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // The sums are taken modulo the turn, and the products fit the sums
    logic signed [PRODUCT_W-1:0] alpha_product;
    logic signed [PRODUCT_W-1:0] beta_product;
    logic signed [PRODUCT_W-1:0] gamma_product;
    logic signed [SUM_W-1:0] phase_sum;
    logic signed [SUM_W-1:0] target_sum;
    logic signed [FREQ_SUM_W-1:0] freq_sum;
    // verilator lint_on UNUSEDSIGNAL
    alpha_product = PRODUCT_W'(residual) * signed'(PRODUCT_W'(alpha));
    beta_product = PRODUCT_W'(residual) * signed'(PRODUCT_W'(beta));
    gamma_product = PRODUCT_W'(residual) * signed'(PRODUCT_W'(gamma));
    phase_sum = (SUM_W'(phase_q) <<< 4) + (SUM_W'(freq_q) <<< 4) + SUM_W'(alpha_product) + SUM_W'(8);
    target_sum = (SUM_W'(target_q) <<< 4) - (SUM_W'(freq_q) <<< 4) - SUM_W'(gamma_product) +
        SUM_W'(7);
    phase_d = phase_sum[PHASE_W+3:4];
    freq_sum = (FREQ_SUM_W'(freq_q) <<< 4) + FREQ_SUM_W'(beta_product) + FREQ_SUM_W'(8);
    freq_d = FREQ_W'(freq_sum >>> 4);
    target_d = target_sum[PHASE_W+3:4];
  end

  // Prediction for the word after the one on the port: the newest fitted
  // phase four words on, or, in the cycle that fits the start word, the start
  // word's own phase three words on
  assign zone_start = zone_start_known ? -FREQ_W'(zone_start_integ) : '0;
  assign predicted = phase_q + (PHASE_W'(freq_q) <<< 2) + PHASE_W'(1 << (FRACTION - 1));
  assign early = {word_phase, 6'd0} + zone_three_q + PHASE_W'(1 << (FRACTION - 1));
  assign ref_valid = state_q == ST_FIT || (start_found && clean);
  assign ref_code = state_q == ST_FIT ? predicted[PHASE_W-1:FRACTION] : early[PHASE_W-1:FRACTION];
  assign recip_load = start_found && clean;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_word_q <= '0;
      count_q      <= '0;
      phase_q      <= '0;
      freq_q       <= '0;
      target_q     <= '0;
      zone_three_q <= '0;
    end else begin
      if (seq_rx_start) begin
        start_word_q <= START_LIMIT;
        count_q      <= '0;
        phase_q      <= '0;
        freq_q       <= zone_start;
        target_q     <= -(PHASE_W'(zone_start) * PHASE_W'(AHEAD));
        zone_three_q <= PHASE_W'(zone_start) * PHASE_W'(ROTATION_FIRST - 1);
      end
      if (start_found) start_word_q <= fit_word;
      if (fit_update) begin
        count_q  <= count_q + 1'b1;
        phase_q  <= phase_d;
        freq_q   <= freq_d;
        target_q <= target_d;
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
      lost_load_q  <= 1'b0;
      lost_integ_q <= '0;
    end else begin
      load_q       <= fit_update && !seq_rx_start;
      choose_q     <= count_q < CHOOSE_WORDS;
      lost_load_q  <= lost_entry && !seq_rx_start;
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
  assign estimate_lost   = state_q == ST_LOST || state_q == ST_FALLBACK;
  assign pull_in         = state_q == ST_FALLBACK;

endmodule
