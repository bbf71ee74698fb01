// Acquisition control: start word, preamble fit and loop modes
//
// From the read gate we count words and look for the first cool word whose
// preamble correlation is strong enough. Its angle steps the code toward the
// nearest bit centre, then an alpha-beta filter with gains from a table fits
// phase and drift over the next 22 words and sets the code and the integrator
// after every fitted word. The loop then coasts until the Mueller-Muller error
// of the word 24 past the start word, and tracks from there. A read with no
// start word, or with a fit ended early by an asperity, falls back and pulls
// in on data.
module kr_tr_acq
  import kr_pkg::*;
#(
    parameter int unsigned PI_LATENCY = 6,
    parameter int unsigned ANGLE_LATENCY = 3,
    parameter int unsigned TRK_LATENCY = 27,
    parameter int unsigned FREQ_LIMIT = 10240
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               read_gate,
    input  logic               seq_rx_start,
    input  logic               seq_rx_replay,
    input  logic        [11:0] fallback_bits,
    input  logic               angle_hot,
    input  logic               word_hot,
    input  logic               word_strong,
    input  logic               error_used,
    input  logic               angle_valid,
    input  logic        [10:0] angle,
    input  logic        [ 8:0] code,
    input  logic        [ 8:0] code_effective,
    input  logic               zone_known,
    input  logic signed [17:0] zone_integ,
    output logic               loop_sync,
    output logic               loop_freeze,
    output logic               loop_run,
    output logic               loop_track,
    output logic               use_track_gains,
    output logic               phase_load,
    output logic        [20:0] phase_target,
    output logic               integ_load,
    output logic signed [17:0] integ_value,
    output logic               receiving,
    output logic               track_end,
    output logic               estimate_lost,
    output logic               pull_in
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
  localparam int unsigned PHASE_W = 9 + FRACTION;
  localparam int unsigned WRAP_W = 7 + FRACTION;
  localparam int unsigned INTEG_W = 18;
  localparam int unsigned FREQ_W = 24;
  localparam int unsigned GAIN_W = 11;
  localparam int unsigned FIT_W = 5;
  localparam int unsigned QUARTER_W = 9;
  localparam int unsigned AHEAD = ANGLE_LATENCY + 1 + PI_LATENCY + 1;
  localparam logic [COUNT_W-1:0] START_LIMIT = 10;
  localparam logic [FIT_W-1:0] FIT_WORDS = 22;
  localparam logic [FIT_W-1:0] FIT_KEEP_WORDS = 8;
  localparam logic [COUNT_W-1:0] TRACK_AFTER = 24;
  localparam logic [10:0] CENTRE_ANGLE = 11'd256;
  localparam logic signed [FREQ_W-1:0] FREQ_MAX = FREQ_W'(FREQ_LIMIT);
  localparam logic signed [FREQ_W-1:0] FREQ_MIN = -FREQ_MAX;
  localparam logic signed [INTEG_W-1:0] INTEG_MAX = INTEG_W'(FREQ_LIMIT);

  // Fit gains in 1/1024 by the count of fitted words, entry n - 1 for word n
  // verilog_format: off
  localparam logic [FIT_WORDS-1:0][GAIN_W-1:0] ALPHA_COLD = {
    11'd174, 11'd182, 11'd190, 11'd199, 11'd210, 11'd221, 11'd233, 11'd247,
    11'd263, 11'd281, 11'd302, 11'd326, 11'd353, 11'd386, 11'd426,
    11'd474, 11'd534, 11'd609, 11'd706, 11'd823, 11'd922, 11'd1024
  };
  localparam logic [FIT_WORDS-1:0][GAIN_W-1:0] BETA_COLD = {
    11'd12, 11'd13, 11'd15, 11'd16, 11'd18, 11'd20, 11'd23, 11'd26,
    11'd29, 11'd34, 11'd39, 11'd46, 11'd56, 11'd68, 11'd85,
    11'd109, 11'd145, 11'd202, 11'd300, 11'd482, 11'd819, 11'd0
  };
  localparam logic [FIT_WORDS-1:0][GAIN_W-1:0] ALPHA_KNOWN = {
    11'd47, 11'd49, 11'd51, 11'd54, 11'd57, 11'd60, 11'd64, 11'd68,
    11'd73, 11'd79, 11'd85, 11'd93, 11'd102, 11'd114, 11'd128,
    11'd146, 11'd171, 11'd205, 11'd256, 11'd341, 11'd512, 11'd1024
  };
  // verilog_format: on

  state_e state_q;
  state_e state_d;
  logic gate_q;
  logic gate_rise;
  logic [COUNT_W-1:0] gate_count_q;
  logic [COUNT_W-1:0] angle_word;
  logic [COUNT_W-1:0] start_word_q;
  logic [COUNT_W-1:0] track_cycle;
  logic [COUNT_W-1:0] fallback_count_q;
  logic [COUNT_W-1:0] fallback_words;
  logic [FIT_W-1:0] fitted_q;
  logic searching;
  logic start_found;
  logic fit_word;
  logic fit_over;
  logic search_over;
  logic signed [QUARTER_W-1:0] media_quarter;
  logic signed [PHASE_W-1:0] media_phase;
  logic signed [FREQ_W-1:0] freq_start;
  logic signed [FREQ_W-1:0] freq_q;
  logic [PHASE_W-1:0] fit_phase_q;
  logic [PHASE_W-1:0] centre_q;
  logic [PHASE_W-1:0] predicted;
  logic signed [WRAP_W-1:0] residual;
  logic [GAIN_W-1:0] alpha;
  logic [GAIN_W-1:0] beta;
  logic [PHASE_W-1:0] fit_phase_d;
  logic signed [FREQ_W-1:0] freq_d;
  logic [PHASE_W-1:0] ahead;
  logic [PHASE_W-1:0] centre_d;
  logic [PHASE_W-1:0] target_d;
  logic fit_update;

  assign gate_rise      = read_gate & !gate_q;
  assign fallback_words = COUNT_W'(fallback_bits >> 3);

  // Word counters. The word on adc_sample is word gate_count_q, and its
  // angle arrives ANGLE_LATENCY cycles later.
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

  assign angle_word = gate_count_q - COUNT_W'(ANGLE_LATENCY);
  assign track_cycle = start_word_q + TRACK_AFTER + COUNT_W'(TRK_LATENCY - 1);

  // Media phase of the word, the angle less the code that moved it
  assign media_quarter = QUARTER_W'(angle - CENTRE_ANGLE - {code_effective, 2'b00});
  assign media_phase = PHASE_W'(media_quarter) <<< (FRACTION - 2);
  assign freq_start = zone_known ? -FREQ_W'(zone_integ) : '0;

  // Start word and fit
  assign searching = state_q == ST_SEARCH && angle_valid && gate_count_q >= COUNT_W'(ANGLE_LATENCY);
  assign start_found = searching && angle_word < START_LIMIT && word_strong && !word_hot;
  assign search_over = searching && angle_word >= START_LIMIT - 1'b1 && !start_found;
  assign fit_word = state_q == ST_FIT && angle_valid && !angle_hot;
  assign fit_over = fit_word && fitted_q == FIT_WORDS - 1'b1;

  always_comb begin
    alpha = zone_known ? ALPHA_KNOWN[fitted_q] : ALPHA_COLD[fitted_q];
    beta  = zone_known ? '0 : BETA_COLD[fitted_q];
  end

  // The integrator takes the fitted drift within its limit. The drift itself
  // runs unlimited, or it would no longer follow the line fit.
  function automatic logic signed [INTEG_W-1:0] integ_of(input logic signed [FREQ_W-1:0] drift);
    if (-drift > FREQ_MAX) return INTEG_MAX;
    if (-drift < FREQ_MIN) return -INTEG_MAX;
    return INTEG_W'(-drift);
  endfunction

  // Gain products rounded half up to 1/4096 codes
  function automatic logic signed [WRAP_W:0] gain_of(input logic signed [WRAP_W-1:0] value,
                                                     input logic [GAIN_W-1:0] gain);
    logic signed [WRAP_W+GAIN_W+1:0] product;
    product = (WRAP_W + GAIN_W + 2)'(value) * (WRAP_W + GAIN_W + 2)'(signed'({1'b0, gain}));
    return (WRAP_W + 1)'((product + (WRAP_W + GAIN_W + 2)'(512)) >>> 10);
  endfunction

  // The first fitted word takes the angle as it is and chooses the bit
  // centre once more, nearest to the present code. Later words move phase
  // and drift by their residual. The start word and the first fitted word
  // both choose the centre from the code, the rest keep it.
  assign predicted = fit_phase_q + PHASE_W'(freq_q);
  assign residual  = WRAP_W'(media_phase - predicted);

  always_comb begin
    fit_phase_d = media_phase;
    freq_d      = freq_start;
    if (state_q == ST_FIT && fitted_q != '0) begin
      fit_phase_d = predicted + PHASE_W'(gain_of(residual, alpha));
      freq_d = freq_q + FREQ_W'(gain_of(residual, beta));
    end
    ahead = fit_phase_d + PHASE_W'(signed'(freq_d) * signed'(PHASE_W'(AHEAD)));
    centre_d = centre_q;
    target_d = centre_q - ahead;
    if (state_q == ST_SEARCH || fitted_q == '0) begin
      target_d = {code, FRACTION'(0)} + PHASE_W'(signed'(WRAP_W'(-{code, FRACTION'(0)} - ahead)));
      centre_d = target_d + ahead;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_word_q <= '0;
      fitted_q     <= '0;
      fit_phase_q  <= '0;
      freq_q       <= '0;
      centre_q     <= '0;
    end else begin
      if (seq_rx_start) begin
        start_word_q <= START_LIMIT;
        fitted_q <= '0;
      end
      if (start_found) start_word_q <= angle_word;
      if (start_found || fit_word) centre_q <= centre_d;
      if (fit_word) begin
        fitted_q    <= fitted_q + 1'b1;
        fit_phase_q <= fit_phase_d;
        freq_q      <= freq_d;
      end
    end
  end

  // Accumulator and integrator loads
  assign fit_update   = start_found || fit_word;
  assign phase_load   = fit_update;
  assign phase_target = target_d;

  always_comb begin
    integ_load  = 1'b0;
    integ_value = '0;
    if (fit_update) begin
      integ_load  = 1'b1;
      integ_value = integ_of(freq_d);
    end
    if (state_q != ST_LOST && state_d == ST_LOST && (zone_known || fitted_q == '0)) begin
      integ_load  = 1'b1;
      integ_value = zone_known ? zone_integ : '0;
    end
  end

  // Modes
  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_SEARCH: begin
        if (start_found) state_d = ST_FIT;
        else if (search_over) state_d = ST_LOST;
      end
      ST_FIT: begin
        if (fit_over) state_d = ST_COAST;
        else if (angle_valid && angle_hot) begin
          state_d = fitted_q >= FIT_KEEP_WORDS ? ST_COAST : ST_LOST;
        end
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  assign loop_sync       = seq_rx_start & !seq_rx_replay;
  assign loop_freeze     = state_q == ST_IDLE || state_q == ST_REPLAY;
  assign loop_run        = state_q == ST_FALLBACK || state_q == ST_TRACK;
  assign loop_track      = loop_run;
  assign use_track_gains = state_q == ST_TRACK;
  assign receiving       = state_q != ST_IDLE;
  assign track_end       = state_q == ST_TRACK && state_d == ST_IDLE;
  assign estimate_lost   = state_q == ST_LOST || state_q == ST_FALLBACK;
  assign pull_in         = state_q == ST_FALLBACK;

endmodule
