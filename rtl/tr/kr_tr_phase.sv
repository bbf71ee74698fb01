// Preamble phase of each raw ADC word for acquisition
//
// Each word is correlated with the period-4 preamble. The start word's coarse
// phase comes from a small octant table of the normalized pair and serves only
// the first step and the first reference; its table cell is registered and
// unfolded in the next cycle. Every fitted word is measured by rotating its
// pair back by a reference angle, where the rotated quadrature times the
// reciprocal amplitude is the small angle left. The sine and cosine are looked
// up a cycle before the word and scaled in its own cycle, and the pairs of the
// three words before it are held so that the first four words are rotated
// together by the start word's reference.
module kr_tr_phase
  import kr_pkg::*;
  import kr_tr_table_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic [        LANES-1:0][ADC_W-1:0] adc_sample,
    input  logic                                seq_rx_start,
    input  logic                                read_gate_rise,
    input  logic [              6:0]            ta_threshold,
    input  logic [        ADC_W+2:0]            acq_detect,
    input  logic [         PI_W+1:0]            ref_code,
    input  logic [         PI_W+1:0]            ref_theta,
    input  logic [         PI_W+1:0]            code_table,
    input  logic                                recip_load,
    output logic [         PI_W+1:0]            table_phase,
    output logic [             14:0]            word_phase,
    output logic [ROTATED_WORDS-1:0][     14:0] batch_delta,
    output logic                                word_strong,
    output logic                                word_hot,
    output logic                                next_hot
);

  localparam int unsigned IQ_W = ADC_W + 3;
  localparam int unsigned MAG_W = IQ_W - 1;
  localparam int unsigned NORM_MSB = MAG_W - 1;
  localparam int unsigned TOP_W = $clog2(MAG_W);
  localparam int unsigned RAW_SUM_W = ADC_W + 4;
  localparam int unsigned CODE_W = PI_W + 2;
  localparam int unsigned MEASURE_W = 15;
  localparam int unsigned SCALED_W = RECIP_W + 1;
  localparam int unsigned PRODUCT_W = TRIG_W + RECIP_W + 1;
  localparam int unsigned TURN_W = IQ_W + SCALED_W + 1;
  localparam int unsigned AMPLITUDE_W = 9;
  localparam int unsigned COARSE_X_CUT = NORM_MSB - COARSE_X_W;
  localparam int unsigned COARSE_Y_CUT = NORM_MSB + 1 - COARSE_Y_W;
  localparam int unsigned HELD = ROTATED_WORDS - 1;
  localparam logic [CODE_W-1:0] QUARTER = CODE_W'(128);
  localparam logic [CODE_W-1:0] CENTRE_CODES = CODE_W'(64);
  localparam logic signed [PRODUCT_W-1:0] SCALE_ROUND = 128;

  logic signed [IQ_W-1:0] in_phase;
  logic signed [IQ_W-1:0] quadrature;
  logic [TOP_W-1:0] top;
  logic signed [RAW_SUM_W-1:0] raw_sum;
  logic signed [RAW_SUM_W-1:0] hot_threshold_q;
  logic hot_check_q;
  logic hot_now;

  // Stage 0 registers, the word on the port a cycle ago
  logic signed [IQ_W-1:0] in_phase_q;
  logic signed [IQ_W-1:0] quadrature_q;
  logic [TOP_W-1:0] top_q;
  logic [AMPLITUDE_W-1:0] amplitude_q;
  logic [1:0] hot_q;
  logic signed [HELD-1:0][IQ_W-1:0] held_in_phase_q;
  logic signed [HELD-1:0][IQ_W-1:0] held_quadrature_q;

  // Lookup registers, for the word on the port now and the one a cycle ago
  logic signed [TRIG_W-1:0] cosine_q;
  logic signed [TRIG_W-1:0] sine_q;
  logic signed [BIAS_W-1:0] lookup_bias_q;
  logic [CODE_W-1:0] lookup_ref_q;
  logic signed [SCALED_W-1:0] cosine_scaled_q;
  logic signed [SCALED_W-1:0] sine_scaled_q;
  logic signed [BIAS_W-1:0] rotate_bias_q;
  logic [CODE_W-1:0] rotate_ref_q;
  logic [RECIP_W-1:0] recip_q;

  logic signed [IQ_W-1:0] in_phase_normal;
  logic signed [IQ_W-1:0] quadrature_normal;
  logic [CODE_W-1:0] base_direct;
  logic [CODE_W-1:0] base_swapped;
  logic [CODE_W-1:0] table_base_q;
  logic [COARSE_W-1:0] table_angle_q;
  logic table_added_q;
  logic [MAG_W-1:0] in_phase_size;
  logic [MAG_W-1:0] quadrature_size;
  logic [MAG_W-1:0] in_phase_fold;
  logic [MAG_W-1:0] quadrature_fold;
  logic [MAG_W-1:0] in_phase_size_raw;
  logic [MAG_W-1:0] quadrature_size_raw;
  logic swap;
  // verilator lint_off UNUSEDSIGNAL
  // The table takes the bits below the leading one
  logic [MAG_W-1:0] major;
  logic [MAG_W-1:0] minor;
  // verilator lint_on UNUSEDSIGNAL
  logic [COARSE_X_W+COARSE_Y_W-1:0] coarse_index;
  logic added;
  // verilator lint_off UNUSEDSIGNAL
  // The small angles are taken modulo the turn, in 1/64 codes
  logic signed [ROTATED_WORDS-1:0][TURN_W-1:0] turned;
  // verilator lint_on UNUSEDSIGNAL
  logic [ROTATED_WORDS-1:0][MEASURE_W-1:0] small_angle;
  logic [MEASURE_W-1:0] rotated_phase;
  logic [MAG_W:0] strength;
  logic [MAG_W-1:0] larger;
  logic [MAG_W-1:0] smaller;
  logic [AMPLITUDE_W-1:0] amplitude;

  // Correlation, and both components shifted up together until one has its
  // first bit below the sign at NORM_MSB
  assign in_phase = IQ_W'(signed'(adc_sample[0])) - IQ_W'(signed'(adc_sample[2])) +
      IQ_W'(signed'(adc_sample[4])) - IQ_W'(signed'(adc_sample[6]));
  assign quadrature = IQ_W'(signed'(adc_sample[3])) - IQ_W'(signed'(adc_sample[1])) +
      IQ_W'(signed'(adc_sample[7])) - IQ_W'(signed'(adc_sample[5]));

  // Sizes in ones' complement
  function automatic logic [MAG_W-1:0] size_of(input logic signed [IQ_W-1:0] value);
    return value[MAG_W-1:0] ^ {MAG_W{value[IQ_W-1]}};
  endfunction

  // The larger leading bit of the two is the leading bit of their sizes'
  // OR, which takes one priority encoder after the correlation
  function automatic logic [TOP_W-1:0] lead_bit(input logic [MAG_W-1:0] value);
    logic [TOP_W-1:0] position;
    position = '0;
    for (int unsigned bit_index = 0; bit_index < MAG_W; bit_index++) begin
      if (value[bit_index]) position = TOP_W'(bit_index);
    end
    return position;
  endfunction

  assign top = lead_bit(size_of(in_phase) | size_of(quadrature));

  // Hot words. The preamble sums to about zero over a word and an asperity
  // adds a major offset. Until this read's profile arrives no word counts as
  // hot, because the threshold of the last read may not be this zone's, and
  // a zero threshold turns the check off.
  always_comb begin
    raw_sum = '0;
    for (int unsigned i = 0; i < LANES; i++) raw_sum = raw_sum + RAW_SUM_W'(signed'(adc_sample[i]));
  end

  assign hot_now = hot_check_q && (raw_sum > hot_threshold_q || raw_sum < -hot_threshold_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hot_q <= '0;
      hot_check_q <= 1'b0;
      hot_threshold_q <= '0;
    end else begin
      hot_q <= {hot_q[0], hot_now};
      if (seq_rx_start) begin
        hot_check_q <= ta_threshold != '0;
        hot_threshold_q <= RAW_SUM_W'({ta_threshold, 1'b0});
      end else if (read_gate_rise) begin
        hot_check_q <= 1'b0;
      end
    end
  end

  assign word_hot = hot_q[1];
  assign next_hot = hot_q[0];

  always_ff @(posedge clk) begin
    in_phase_q        <= in_phase;
    quadrature_q      <= quadrature;
    top_q             <= top;
    held_in_phase_q   <= {held_in_phase_q[HELD-2:0], in_phase_q};
    held_quadrature_q <= {held_quadrature_q[HELD-2:0], quadrature_q};
  end

  // Sine, cosine and bias of the reference angle, a cycle before the word
  always_ff @(posedge clk) begin
    cosine_q      <= COSINE[ref_theta];
    sine_q        <= SINE[ref_theta];
    lookup_bias_q <= BIAS[ref_theta[6:0]^7'h40];
    lookup_ref_q  <= ref_code;
  end

  // Scaled by the reciprocal amplitude in the word's own cycle
  always_ff @(posedge clk) begin
    cosine_scaled_q <= SCALED_W'((cosine_q * signed'({1'b0, recip_q}) + SCALE_ROUND) >>> 8);
    sine_scaled_q <= SCALED_W'((sine_q * signed'({1'b0, recip_q}) + SCALE_ROUND) >>> 8);
    rotate_bias_q <= lookup_bias_q;
    rotate_ref_q <= lookup_ref_q;
  end

  // Table phase: the coarse octant angle unfolded to the turn, less the angle
  // of a word sampled at the bit centre. The fold adds the octant angle to a
  // multiple of a bit or subtracts it.

  // The multiple of a bit that the fold adds, for either outcome of the
  // octant compare, less the angle of a word sampled at the bit centre
  function automatic logic [CODE_W-1:0] quadrant_base(
      input logic in_phase_negative, input logic quadrature_negative, input logic swapped);
    case ({
      in_phase_negative, quadrature_negative, swapped
    })
      3'b001:  return QUARTER;
      3'b011:  return 3 * QUARTER;
      3'b100:  return 2 * QUARTER;
      3'b101:  return QUARTER;
      3'b110:  return 2 * QUARTER;
      3'b111:  return 3 * QUARTER;
      default: return '0;
    endcase
  endfunction

  assign in_phase_normal = in_phase_q <<< (TOP_W'(NORM_MSB) - top_q);
  assign quadrature_normal = quadrature_q <<< (TOP_W'(NORM_MSB) - top_q);
  assign in_phase_fold = size_of(in_phase_normal);
  assign quadrature_fold = size_of(quadrature_normal);
  // The fold compares the sizes before the shift, which it does not change,
  // except that a negative component shifted in ones' complement gains ones
  // below the shifted size and wins a tie
  assign in_phase_size_raw = size_of(in_phase_q);
  assign quadrature_size_raw = size_of(quadrature_q);
  assign swap = quadrature_size_raw > in_phase_size_raw ||
      (quadrature_size_raw == in_phase_size_raw && top_q != TOP_W'(NORM_MSB) &&
       quadrature_q[IQ_W-1] && !in_phase_q[IQ_W-1]);
  assign major = swap ? quadrature_fold : in_phase_fold;
  assign minor = swap ? in_phase_fold : quadrature_fold;
  assign coarse_index = {major[COARSE_X_CUT+:COARSE_X_W], minor[COARSE_Y_CUT+:COARSE_Y_W]};
  assign added = swap == (in_phase_q[IQ_W-1] ^ quadrature_q[IQ_W-1]);
  assign base_direct = quadrant_base(
      in_phase_q[IQ_W-1], quadrature_q[IQ_W-1], 1'b0
  ) - code_table - CENTRE_CODES;
  assign base_swapped = quadrant_base(
      in_phase_q[IQ_W-1], quadrature_q[IQ_W-1], 1'b1
  ) - code_table - CENTRE_CODES;

  always_ff @(posedge clk) begin
    table_base_q  <= swap ? base_swapped : base_direct;
    table_angle_q <= COARSE[coarse_index];
    table_added_q <= added;
  end

  assign table_phase = table_added_q ? table_base_q + CODE_W'(table_angle_q)
      : table_base_q - CODE_W'(table_angle_q);

  // Rotated phase: the reference plus the small angle left, in 1/64 codes.
  // The held words of the start share the word's reference, and the bias and
  // rounding join the products' sum.
  function automatic logic signed [TURN_W-1:0] pair_sum(
      input logic signed [IQ_W-1:0] pair_in_phase, input logic signed [IQ_W-1:0] pair_quadrature);
    return TURN_W'(pair_quadrature) * TURN_W'(cosine_scaled_q) -
        TURN_W'(pair_in_phase) * TURN_W'(sine_scaled_q) + TURN_W'(32) -
        (TURN_W'(rotate_bias_q) <<< 6);
  endfunction

  always_comb begin
    for (int unsigned j = 0; j < ROTATED_WORDS; j++) begin
      logic signed [IQ_W-1:0] pair_in_phase;
      logic signed [IQ_W-1:0] pair_quadrature;
      pair_in_phase = j == HELD ? in_phase_q : held_in_phase_q[HELD-1-j];
      pair_quadrature = j == HELD ? quadrature_q : held_quadrature_q[HELD-1-j];
      turned[j] = pair_sum(pair_in_phase, pair_quadrature);
      small_angle[j] = MEASURE_W'(turned[j] >> 6);
    end
  end

  // The reference joins the word's own sum, so that one adder follows the
  // products
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // Taken modulo the turn
    logic [TURN_W-1:0] rotated;
    // verilator lint_on UNUSEDSIGNAL
    rotated = TURN_W'(pair_sum(in_phase_q, quadrature_q)) + (TURN_W'(rotate_ref_q) << 12);
    rotated_phase = rotated[6+:MEASURE_W];
  end

  // Strength and amplitude. The fit of the start word loads the reciprocal
  // of its amplitude. We take the larger of two segments (within -3% and
  // +0.8% of the size) rather than the larger plus 3/8 of the smaller (up to
  // +7%), because the first words' small angles on a cold read reach several
  // codes and scale with that error.
  assign in_phase_size = MAG_W'(in_phase_q < 0 ? -in_phase_q : in_phase_q);
  assign quadrature_size = MAG_W'(quadrature_q < 0 ? -quadrature_q : quadrature_q);
  assign strength = (MAG_W + 1)'(in_phase_size) + (MAG_W + 1)'(quadrature_size);
  assign larger = in_phase_size > quadrature_size ? in_phase_size : quadrature_size;
  assign smaller = in_phase_size > quadrature_size ? quadrature_size : in_phase_size;
  always_comb begin
    logic [AMPLITUDE_W-1:0] segment;
    segment   = AMPLITUDE_W'(larger) - AMPLITUDE_W'(larger >> 3) + AMPLITUDE_W'(smaller >> 1);
    amplitude = segment > AMPLITUDE_W'(larger) ? segment : AMPLITUDE_W'(larger);
  end

  always_ff @(posedge clk) begin
    word_phase  <= rotated_phase;
    batch_delta <= small_angle;
    word_strong <= strength >= (MAG_W + 1)'(acq_detect);
    amplitude_q <= amplitude;
    if (recip_load) recip_q <= RECIP[amplitude_q];
  end

endmodule
