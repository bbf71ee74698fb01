// Acquisition control: zero-phase start, frequency estimate and loop modes
//
// From the read gate we count words. The angles of words 3, 4 and 5 give the
// media phase (angle less the code in force for that word). Word 3 alone sets
// a coarse step, then a fit over the three words sets a step predicted to the
// first word it reaches and loads the frequency into the integrator. The loop
// then runs on the angles up to the acquisition length, with gains that start
// high and fall as the angles add up. The first hot raw word ends the
// estimate: with 8 or more fitted words the loop coasts on them, with fewer it
// keeps their phase, takes the zone's frequency when it is known, and pulls in
// on data after the acquisition length.
module kr_tr_acq
  import kr_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               read_gate,
    input  logic               seq_rx_start,
    input  logic               seq_rx_replay,
    input  logic        [11:0] acq_bits,
    input  logic        [11:0] fallback_bits,
    input  logic               angle_hot,
    input  logic               error_used,
    input  logic               angle_valid,
    input  logic        [10:0] angle,
    input  logic        [ 8:0] code_effective,
    input  logic        [ 5:0] mm_warmup,
    input  logic               zone_known,
    input  logic signed [17:0] zone_integ,
    output logic               loop_sync,
    output logic               loop_freeze,
    output logic               loop_run,
    output logic               loop_track,
    output logic               use_track_gains,
    output logic               use_mm,
    output logic               iq_valid,
    output logic signed [ 9:0] iq_error,
    output logic               step_valid,
    output logic        [20:0] step_target,
    output logic               integ_load,
    output logic signed [17:0] integ_value,
    output logic               receiving,
    output logic               gain_boost,
    output logic        [ 3:0] boost_kp_shift,
    output logic        [ 3:0] boost_ki_shift,
    output logic               track_end,
    output logic               estimate_lost,
    output logic               pull_in
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_ESTIMATE,
    ST_COAST,
    ST_LOST,
    ST_LOOP,
    ST_FALLBACK,
    ST_TRACK,
    ST_REPLAY
  } state_e;

  localparam int unsigned COUNT_W = 10;
  localparam int unsigned QUARTER_W = 9;
  localparam logic [COUNT_W-1:0] START_LIMIT = 4;
  localparam logic [COUNT_W-1:0] WORD_COARSE = 7;
  localparam logic [COUNT_W-1:0] WORD_SECOND = 8;
  localparam logic [COUNT_W-1:0] WORD_THIRD = 9;
  localparam logic [10:0] CENTRE_ANGLE = 11'd256;
  localparam logic [COUNT_W-1:0] ANGLE_LATENCY = 4;
  localparam logic [COUNT_W-1:0] FIT_KEEP_WORDS = 8;

  state_e state_q;
  state_e state_d;
  logic gate_q;
  logic gate_rise;
  logic [COUNT_W-1:0] gate_count_q;
  logic [COUNT_W-1:0] estimate_count_q;
  logic [COUNT_W-1:0] fallback_count_q;
  logic [5:0] mm_count_q;
  logic [COUNT_W-1:0] acq_cycles;
  logic [COUNT_W-1:0] fallback_cycles;
  logic acq_over;
  logic loop_over;
  logic [COUNT_W-1:0] angle_count;
  logic fit_seen_q;
  logic signed [QUARTER_W-1:0] media_phase;
  logic signed [QUARTER_W-1:0] relative_phase;
  logic signed [QUARTER_W-1:0] first_phase_q;
  logic signed [15:0] centre_phase_q;
  logic signed [15:0] predicted_phase;

  assign gate_rise       = read_gate & !gate_q;
  assign acq_cycles      = COUNT_W'(acq_bits >> 3);
  assign fallback_cycles = COUNT_W'(fallback_bits >> 3);
  assign acq_over        = gate_count_q >= acq_cycles;
  assign loop_over       = gate_count_q >= acq_cycles + ANGLE_LATENCY - 1;

  // Word counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q           <= 1'b0;
      gate_count_q     <= '1;
      estimate_count_q <= '1;
      fallback_count_q <= '0;
    end else begin
      gate_q <= read_gate;
      if (gate_rise) gate_count_q <= '0;
      else if (gate_count_q != '1) gate_count_q <= gate_count_q + 1'b1;
      if (gate_rise) estimate_count_q <= '0;
      else if (estimate_count_q != '1) estimate_count_q <= estimate_count_q + 1'b1;
      if (!loop_track) mm_count_q <= '0;
      else if (mm_count_q != '1) mm_count_q <= mm_count_q + 1'b1;
      if (state_q != ST_FALLBACK) fallback_count_q <= '0;
      else if (error_used && fallback_count_q != '1) fallback_count_q <= fallback_count_q + 1'b1;
    end
  end

  // Phase of the media, the angle less the code in force for its word
  assign iq_error       = 10'(signed'(QUARTER_W'(angle - CENTRE_ANGLE)));
  assign media_phase    = QUARTER_W'(angle - CENTRE_ANGLE - {code_effective, 2'b00});
  assign relative_phase = media_phase - first_phase_q;

  always_ff @(posedge clk) begin
    if (state_q == ST_ESTIMATE && angle_valid) begin
      if (estimate_count_q == WORD_COARSE) first_phase_q <= media_phase;
      if (estimate_count_q == WORD_SECOND) begin
        centre_phase_q <= (16'(first_phase_q) <<< 2) + (16'(relative_phase) <<< 1);
      end
    end
  end

  // Phase predicted 13 words past the fit centre, in 1/16 codes
  assign predicted_phase = centre_phase_q + 16'(relative_phase) * 16'sd27;

  always_comb begin
    step_valid  = 1'b0;
    step_target = '0;
    integ_load  = 1'b0;
    integ_value = '0;
    if (state_q == ST_ESTIMATE && angle_valid && !angle_hot) begin
      if (estimate_count_q == WORD_COARSE) begin
        step_valid  = 1'b1;
        step_target = 21'(-media_phase) << 10;
      end
      if (estimate_count_q == WORD_THIRD) begin
        step_valid  = 1'b1;
        step_target = 21'(-predicted_phase) << 8;
        integ_load  = 1'b1;
        integ_value = -(18'(relative_phase) <<< 9);
      end
    end
    if (state_q != ST_FALLBACK && state_d == ST_FALLBACK && (zone_known || !fit_seen_q)) begin
      integ_load  = 1'b1;
      integ_value = zone_known ? zone_integ : '0;
    end
  end

  // Modes
  always_comb begin
    state_d = state_q;
    case (state_q)
      ST_ESTIMATE: begin
        if (angle_valid && angle_hot) state_d = ST_LOST;
        else if (acq_over) state_d = ST_FALLBACK;
        else if (estimate_count_q == WORD_THIRD && angle_valid) state_d = ST_LOOP;
      end
      ST_LOOP: begin
        if (loop_over) state_d = ST_TRACK;
        else if (angle_valid && angle_hot)
          state_d = angle_count > FIT_KEEP_WORDS ? ST_COAST : ST_LOST;
      end
      ST_COAST: begin
        if (loop_over) state_d = ST_TRACK;
      end
      ST_LOST: begin
        if (acq_over) state_d = ST_FALLBACK;
      end
      ST_FALLBACK: begin
        if (fallback_count_q >= fallback_cycles) state_d = ST_TRACK;
      end
      default: ;
    endcase
    if (state_q != ST_IDLE && state_q != ST_REPLAY && !read_gate) state_d = ST_IDLE;
    if (seq_rx_start) begin
      if (seq_rx_replay) state_d = ST_REPLAY;
      else if (gate_count_q < START_LIMIT) state_d = ST_ESTIMATE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      fit_seen_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_d == ST_LOOP) fit_seen_q <= 1'b1;
      else if (state_d == ST_IDLE || state_d == ST_ESTIMATE) fit_seen_q <= 1'b0;
    end
  end

  assign loop_sync       = seq_rx_start & !seq_rx_replay;
  assign loop_freeze     = state_q == ST_IDLE || state_q == ST_REPLAY;
  assign loop_run        = state_q == ST_LOOP || state_q == ST_FALLBACK || state_q == ST_TRACK;
  assign loop_track      = state_q == ST_FALLBACK || state_q == ST_TRACK;
  assign use_track_gains = state_q == ST_TRACK;
  assign use_mm          = loop_track & (mm_count_q >= mm_warmup);
  assign iq_valid        = angle_valid & !angle_hot & !loop_track;
  assign receiving       = state_q != ST_IDLE;
  assign track_end       = state_q == ST_TRACK && state_d == ST_IDLE;
  assign estimate_lost   = state_q == ST_LOST || state_q == ST_FALLBACK;
  assign pull_in         = state_q == ST_FALLBACK;

  // Acquisition gains that follow a least-squares fit of the angles so far,
  // counted from the first estimation word
  assign angle_count     = estimate_count_q - WORD_COARSE + 1'b1;
  assign gain_boost      = state_q == ST_LOOP;

  always_comb begin
    boost_kp_shift = angle_count < 10 ? 4'd3 : 4'd4;
    if (angle_count < 6) boost_ki_shift = 4'd4;
    else if (angle_count < 8) boost_ki_shift = 4'd5;
    else if (angle_count < 11) boost_ki_shift = 4'd6;
    else if (angle_count < 16) boost_ki_shift = 4'd7;
    else boost_ki_shift = 4'd8;
  end

endmodule
