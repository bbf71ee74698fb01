// Preamble phase of each raw ADC word for acquisition
//
// Each word is correlated with the period-4 preamble. Its media phase comes
// either from an octant table of the normalized pair, or, once the fit has a
// prediction for the word, from the pair rotated back by the predicted angle,
// where the rotated quadrature times the reciprocal amplitude is the small
// angle left. The sine and cosine are looked up a cycle before the word and
// scaled in its own cycle, so a word's phase leaves two cycles after it. The
// octant table is indexed by both components shifted together until one has
// its first bit below the sign at bit 8, in ones' complement.
module kr_tr_phase
  import kr_pkg::*;
  import kr_tr_table_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [LANES-1:0][ADC_W-1:0] adc_sample,
    input  logic                        seq_rx_start,
    input  logic                        read_gate_rise,
    input  logic [      6:0]            ta_threshold,
    input  logic [ADC_W+2:0]            acq_detect,
    input  logic                        ref_valid,
    input  logic [ PI_W+1:0]            ref_code,
    input  logic [ PI_W+1:0]            code_lookup,
    input  logic [ PI_W+1:0]            code_table,
    input  logic                        recip_load,
    output logic [     14:0]            word_phase,
    output logic                        word_strong,
    output logic                        word_hot,
    output logic                        next_hot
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
  localparam int unsigned FIXED_W = CODE_W + 12;
  localparam int unsigned AMPLITUDE_W = 9;
  localparam int unsigned OCTANT_CUT = NORM_MSB - OCTANT_X_W;
  localparam logic [MEASURE_W-1:0] QUARTER = MEASURE_W'(1 << 13);
  localparam logic [CODE_W-1:0] CENTRE_CODES = CODE_W'(64);
  localparam logic signed [PRODUCT_W-1:0] SCALE_ROUND = 128;

  logic signed [IQ_W-1:0] in_phase;
  logic signed [IQ_W-1:0] quadrature;
  logic [TOP_W-1:0] in_phase_top;
  logic [TOP_W-1:0] quadrature_top;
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

  // Lookup registers, for the word on the port now and the one a cycle ago
  logic signed [TRIG_W-1:0] cosine_q;
  logic signed [TRIG_W-1:0] sine_q;
  logic signed [BIAS_W-1:0] lookup_bias_q;
  logic [CODE_W-1:0] lookup_ref_q;
  logic lookup_rotate_q;
  logic signed [SCALED_W-1:0] cosine_scaled_q;
  logic signed [SCALED_W-1:0] sine_scaled_q;
  logic signed [BIAS_W-1:0] rotate_bias_q;
  logic [CODE_W-1:0] rotate_ref_q;
  logic rotate_q;
  logic [RECIP_W-1:0] recip_q;

  logic [CODE_W-1:0] theta;
  logic signed [IQ_W-1:0] in_phase_normal;
  logic signed [IQ_W-1:0] quadrature_normal;
  logic [MEASURE_W-1:0] base_direct;
  logic [MEASURE_W-1:0] base_swapped;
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
  logic [OCTANT_X_W+OCTANT_Y_W-1:0] octant_index;
  logic added;
  logic [MEASURE_W-1:0] octant_part;
  logic [MEASURE_W-1:0] table_phase;
  // verilator lint_off UNUSEDSIGNAL
  // The rotated phase is taken modulo the turn, in 1/64 codes
  logic signed [TURN_W-1:0] turned;
  logic [FIXED_W-1:0] rotated;
  // verilator lint_on UNUSEDSIGNAL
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

  function automatic logic [TOP_W-1:0] lead_bit(input logic signed [IQ_W-1:0] value);
    logic [TOP_W-1:0] position;
    position = '0;
    for (int unsigned bit_index = 0; bit_index < MAG_W; bit_index++) begin
      if (value[bit_index] != value[IQ_W-1]) position = TOP_W'(bit_index);
    end
    return position;
  endfunction

  assign in_phase_top = lead_bit(in_phase);
  assign quadrature_top = lead_bit(quadrature);
  assign top = in_phase_top > quadrature_top ? in_phase_top : quadrature_top;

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
    in_phase_q   <= in_phase;
    quadrature_q <= quadrature;
    top_q        <= top;
  end

  // Sine, cosine and bias of the reference angle, a cycle before the word
  assign theta = ref_code + code_lookup + CENTRE_CODES;

  always_ff @(posedge clk) begin
    cosine_q      <= COSINE[theta];
    sine_q        <= SINE[theta];
    lookup_bias_q <= BIAS[theta[6:0]^7'h40];
    lookup_ref_q  <= ref_code;
  end

  // Scaled by the reciprocal amplitude in the word's own cycle
  always_ff @(posedge clk) begin
    cosine_scaled_q <= SCALED_W'((cosine_q * signed'({1'b0, recip_q}) + SCALE_ROUND) >>> 8);
    sine_scaled_q <= SCALED_W'((sine_q * signed'({1'b0, recip_q}) + SCALE_ROUND) >>> 8);
    rotate_bias_q <= lookup_bias_q;
    rotate_ref_q <= lookup_ref_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_rotate_q <= 1'b0;
      rotate_q        <= 1'b0;
    end else begin
      lookup_rotate_q <= ref_valid;
      rotate_q        <= lookup_rotate_q;
    end
  end

  // Table phase: the octant angle unfolded to the turn, less the angle of a
  // word sampled at the bit centre and the bias at its sampling error. The
  // fold adds the octant angle to a multiple of a bit or subtracts it, and
  // the table holds the angle with the bias of either case.
  function automatic logic [MAG_W-1:0] size_of(input logic signed [IQ_W-1:0] value);
    return value[MAG_W-1:0] ^ {MAG_W{value[IQ_W-1]}};
  endfunction

  // The multiple of a bit that the fold adds, for either outcome of the
  // octant compare, less the angle of a word sampled at the bit centre
  function automatic logic [MEASURE_W-1:0] quadrant_base(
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
  assign octant_index = {major[OCTANT_CUT+:OCTANT_X_W], minor[OCTANT_CUT+:OCTANT_Y_W]};
  assign added = swap == (in_phase_q[IQ_W-1] ^ quadrature_q[IQ_W-1]);
  assign octant_part = added ? MEASURE_W'(OCTANT_PLUS[octant_index])
      : MEASURE_W'(OCTANT_MINUS[octant_index]);
  assign base_direct = quadrant_base(
      in_phase_q[IQ_W-1], quadrature_q[IQ_W-1], 1'b0
  ) - {code_table + CENTRE_CODES, 6'd0};
  assign base_swapped = quadrant_base(
      in_phase_q[IQ_W-1], quadrature_q[IQ_W-1], 1'b1
  ) - {code_table + CENTRE_CODES, 6'd0};
  assign table_phase = octant_part + (swap ? base_swapped : base_direct);

  // Rotated phase: the reference plus the small angle left, in 1/64 codes
  assign turned = TURN_W'(quadrature_q) * TURN_W'(cosine_scaled_q) -
      TURN_W'(in_phase_q) * TURN_W'(sine_scaled_q);
  assign rotated = {rotate_ref_q, 12'd0} + FIXED_W'(turned) + FIXED_W'(32);
  assign rotated_phase = rotated[FIXED_W-1:6] - MEASURE_W'(rotate_bias_q);

  // Strength and amplitude. The fit of the start word loads the reciprocal
  // of its amplitude.
  assign in_phase_size = MAG_W'(in_phase_q < 0 ? -in_phase_q : in_phase_q);
  assign quadrature_size = MAG_W'(quadrature_q < 0 ? -quadrature_q : quadrature_q);
  assign strength = (MAG_W + 1)'(in_phase_size) + (MAG_W + 1)'(quadrature_size);
  assign larger = in_phase_size > quadrature_size ? in_phase_size : quadrature_size;
  assign smaller = in_phase_size > quadrature_size ? quadrature_size : in_phase_size;
  assign amplitude = AMPLITUDE_W'(larger) + AMPLITUDE_W'((MAG_W + 2)'(smaller) * 3 >> 3);

  always_ff @(posedge clk) begin
    word_phase  <= rotate_q ? rotated_phase : table_phase;
    word_strong <= strength >= (MAG_W + 1)'(acq_detect);
    amplitude_q <= amplitude;
    if (recip_load) recip_q <= RECIP[amplitude_q];
  end

endmodule
