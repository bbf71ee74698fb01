// Digital AGC: scale the baseline-restored samples by an unsigned gain.
// After a start the gain is preset from the mean square of four preamble words,
// the first that lie past the largest gate lead, through a reciprocal
// square-root table. A tracking loop then drives the mean square of the output
// toward the target amplitude squared, on words scaled by the preset gain.
module kr_fe_agc
  import kr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic        start,
    input logic [11:0] gain_init,
    input logic [ 3:0] shift,
    input logic [ 6:0] amplitude,

    input logic [LANES-1:0][ADC_W:0] base_agc_sample_s1,
    input logic                      loop_update_s3,
    input logic                      loop_held_s3,
    input logic                      preset_word_s3,

    output logic [LANES-1:0][ADC_W+1:0] agc_fir_sample_s3
);

  localparam int unsigned IN_W = ADC_W + 1;
  localparam int unsigned GAIN_W = 12;
  localparam int unsigned GAIN_FRAC = 8;
  localparam int unsigned ACC_W = 24;
  localparam int unsigned ACC_EXTRA = ACC_W - GAIN_W;
  localparam int unsigned PRODUCT_W = IN_W + GAIN_W + 1;
  localparam int unsigned GAIN_SPLIT = 6;
  localparam int unsigned HIGH_W = IN_W + GAIN_W - GAIN_SPLIT + 1;
  localparam int unsigned LOW_W = IN_W + GAIN_SPLIT + 1;
  localparam int unsigned OUT_W = ADC_W + 2;
  localparam int unsigned SQUARE_W = 2 * IN_W - 1;
  localparam int unsigned SQUARE_SUM_W = SQUARE_W + 3;
  localparam int unsigned ENERGY_W = 20;
  localparam int unsigned MEAN_W = 14;
  localparam int unsigned CLIP_W = 16;
  localparam int unsigned ERROR_W = 21;
  localparam int unsigned STEP_W = ERROR_W + 8;
  localparam int unsigned TABLE_W = 10;
  localparam int unsigned SCALE_W = 7 + TABLE_W;
  localparam int unsigned MEASURE_WORDS = 4;
  localparam logic [ACC_W-1:0] GAIN_RESET = ACC_W'(12'h100) << ACC_EXTRA;

  typedef enum logic [2:0] {
    AGC_IDLE,
    AGC_MEASURE,
    AGC_NORMALIZE,
    AGC_SCALE,
    AGC_LOAD,
    AGC_TRACK
  } agc_state_e;

  agc_state_e state_q;
  logic [1:0] count_q;
  logic [ENERGY_W-1:0] energy_q;
  logic [2:0] norm_shift_q;
  logic [5:0] norm_index_q;
  logic norm_zero_q;
  logic [SCALE_W-1:0] scale_q;
  logic [ACC_W-1:0] gain_q;
  logic tracking_q;

  logic [13:0] target_square_q;
  logic [GAIN_W-1:0] gain;

  logic signed [LANES-1:0][HIGH_W-1:0] high_s2_q;
  logic signed [LANES-1:0][LOW_W-1:0] low_s2_q;
  logic [LANES-1:0][SQUARE_W-1:0] square_s2_q;
  logic tag_s2_q;
  logic signed [LANES-1:0][OUT_W-1:0] sample_s3_q;
  logic [SQUARE_SUM_W-1:0] square_sum_s3_q;
  logic tag_s3_q;
  logic [LANES-1:0][CLIP_W-1:0] clip_s4_q;
  logic track_s4_q;
  logic signed [STEP_W-1:0] step_s5_q;
  logic track_s5_q;

  logic [SQUARE_SUM_W-1:0] square_sum;
  logic [CLIP_W+2:0] clip_sum;
  logic [CLIP_W-1:0] clip_limit;
  logic [MEAN_W-1:0] mean_square;
  logic [5:0] mean_index;
  logic [2:0] mean_shift;
  logic [SCALE_W-3:0] preset_scaled;
  logic [GAIN_W-1:0] preset_gain;
  logic signed [ERROR_W-1:0] power_target;
  logic signed [ERROR_W-1:0] error_s4;
  logic signed [STEP_W-1:0] gain_next;

  assign gain = gain_q[ACC_W-1-:GAIN_W];
  assign clip_limit = CLIP_W'({target_square_q, 2'b00});
  assign power_target = $signed(ERROR_W'({target_square_q, 3'b000}));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_square_q <= '0;
    end else begin
      target_square_q <= 14'(amplitude) * 14'(amplitude);
    end
  end

  // Gain product and squares for the preset. The product is formed by the
  // upper and lower half of the gain, which the rounding stage joins,
  // because the whole product does not fit the cycle after the baseline.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_s2_q   <= '0;
      low_s2_q    <= '0;
      square_s2_q <= '0;
      tag_s2_q    <= 1'b0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        high_s2_q[lane] <= HIGH_W'($signed(
            base_agc_sample_s1[lane]
        )) * $signed(
            HIGH_W'(gain[GAIN_W-1:GAIN_SPLIT])
        );
        low_s2_q[lane] <= LOW_W'($signed(
            base_agc_sample_s1[lane]
        )) * $signed(
            LOW_W'(gain[GAIN_SPLIT-1:0])
        );
        square_s2_q[lane] <= $unsigned(
            SQUARE_W'($signed(
                base_agc_sample_s1[lane]
            )) * SQUARE_W'($signed(
                base_agc_sample_s1[lane]
            ))
        );
      end
      tag_s2_q <= tracking_q && !start;
    end
  end

  // Round and saturate
  always_comb begin
    square_sum = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      square_sum = square_sum + SQUARE_SUM_W'(square_s2_q[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_s3_q <= '0;
      square_sum_s3_q <= '0;
      tag_s3_q <= 1'b0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        sample_s3_q[lane] <= round_saturate(
            (PRODUCT_W'($signed(
                high_s2_q[lane]
            )) <<< GAIN_SPLIT) + PRODUCT_W'($signed(
                low_s2_q[lane]))
        );
      end
      square_sum_s3_q <= square_sum;
      tag_s3_q <= tag_s2_q && !start;
    end
  end

  // Clipped output power
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_s4_q  <= '0;
      track_s4_q <= 1'b0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        clip_s4_q[lane] <= clip_square(sample_s3_q[lane], clip_limit);
      end
      track_s4_q <= tag_s3_q && loop_update_s3 && !start;
    end
  end

  always_comb begin
    clip_sum = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      clip_sum = clip_sum + (CLIP_W + 3)'(clip_s4_q[lane]);
    end
  end

  // Error and tracking step. The step is shifted before its register, so the
  // gain loop holds only the add.
  assign error_s4 = power_target - $signed(ERROR_W'(clip_sum));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_s5_q  <= '0;
      track_s5_q <= 1'b0;
    end else begin
      step_s5_q  <= (STEP_W'(error_s4) <<< 4) >>> shift;
      track_s5_q <= track_s4_q && !start;
    end
  end

  // Preset arithmetic
  assign mean_square = (energy_q[ENERGY_W-1:5] > (ENERGY_W - 5)'((1 << MEAN_W) - 1)) ?
      {MEAN_W{1'b1}} : energy_q[MEAN_W+4:5];

  always_comb begin
    mean_shift = 3'd6;
    for (int step_index = 0; step_index <= 6; step_index++) begin
      if (mean_square[2*step_index+1] || mean_square[2*step_index]) begin
        mean_shift = 3'(6 - step_index);
      end
    end
  end

  assign mean_index = 6'((mean_square << (2 * mean_shift)) >> (MEAN_W - 6));
  assign preset_scaled = (SCALE_W - 2)'(((SCALE_W + 6)'(scale_q) << norm_shift_q) >> 8);
  assign preset_gain = (preset_scaled > (SCALE_W - 2)'((1 << GAIN_W) - 1)) ?
      {GAIN_W{1'b1}} : preset_scaled[GAIN_W-1:0];

  // Tracking update
  assign gain_next = $signed({5'b0, gain_q}) + step_s5_q;

  // Preset sequence and gain
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= AGC_IDLE;
      count_q <= '0;
      energy_q <= '0;
      norm_shift_q <= '0;
      norm_index_q <= '0;
      norm_zero_q <= 1'b0;
      scale_q <= '0;
      gain_q <= GAIN_RESET;
      tracking_q <= 1'b0;
    end else if (start) begin
      state_q <= AGC_MEASURE;
      count_q <= '0;
      energy_q <= '0;
      gain_q <= ACC_W'(gain_init) << ACC_EXTRA;
      tracking_q <= 1'b0;
    end else begin
      unique case (state_q)
        AGC_MEASURE: begin
          if (loop_held_s3) begin
            count_q  <= '0;
            energy_q <= '0;
          end else if (loop_update_s3 && preset_word_s3) begin
            count_q  <= count_q + 2'd1;
            energy_q <= energy_q + ENERGY_W'(square_sum_s3_q);
            if (count_q == 2'(MEASURE_WORDS - 1)) begin
              state_q <= AGC_NORMALIZE;
            end
          end
        end
        AGC_NORMALIZE: begin
          norm_shift_q <= mean_shift;
          norm_index_q <= mean_index;
          norm_zero_q <= (mean_square == '0);
          state_q <= AGC_SCALE;
        end
        AGC_SCALE: begin
          scale_q <= SCALE_W'(amplitude) * SCALE_W'(rsqrt(norm_index_q));
          state_q <= AGC_LOAD;
        end
        AGC_LOAD: begin
          if (!norm_zero_q) begin
            gain_q <= ACC_W'(preset_gain) << ACC_EXTRA;
          end
          tracking_q <= 1'b1;
          state_q <= AGC_TRACK;
        end
        AGC_TRACK: begin
          if (track_s5_q) begin
            gain_q <= saturate_gain(gain_next);
          end
        end
        default: begin
          state_q <= AGC_IDLE;
        end
      endcase
    end
  end

  assign agc_fir_sample_s3 = sample_s3_q;

  function automatic logic signed [OUT_W-1:0] round_saturate(
      input logic signed [PRODUCT_W-1:0] product);
    logic signed [PRODUCT_W-1:0] rounded;
    rounded = (product + PRODUCT_W'(128)) >>> GAIN_FRAC;
    if (rounded > PRODUCT_W'(255)) return OUT_W'(255);
    if (rounded < -PRODUCT_W'(256)) return OUT_W'(-256);
    return rounded[OUT_W-1:0];
  endfunction

  function automatic logic [CLIP_W-1:0] clip_square(input logic signed [OUT_W-1:0] sample,
                                                    input logic [CLIP_W-1:0] limit);
    logic [2*OUT_W-1:0] square;
    square = $unsigned((2 * OUT_W)'(sample) * (2 * OUT_W)'(sample));
    return (square > (2 * OUT_W)'(limit)) ? limit : square[CLIP_W-1:0];
  endfunction

  function automatic logic [ACC_W-1:0] saturate_gain(input logic signed [STEP_W-1:0] value);
    if (value < 0) return '0;
    if (value > $signed(STEP_W'({ACC_W{1'b1}}))) return {ACC_W{1'b1}};
    return value[ACC_W-1:0];
  endfunction

  // Reciprocal square root, round(4096 / sqrt(index + 0.5)) for index 16 to 63
  function automatic logic [TABLE_W-1:0] rsqrt(input logic [5:0] index);
    unique case (index)
      6'd16:   return 10'd1008;
      6'd17:   return 10'd979;
      6'd18:   return 10'd952;
      6'd19:   return 10'd928;
      6'd20:   return 10'd905;
      6'd21:   return 10'd883;
      6'd22:   return 10'd864;
      6'd23:   return 10'd845;
      6'd24:   return 10'd828;
      6'd25:   return 10'd811;
      6'd26:   return 10'd796;
      6'd27:   return 10'd781;
      6'd28:   return 10'd767;
      6'd29:   return 10'd754;
      6'd30:   return 10'd742;
      6'd31:   return 10'd730;
      6'd32:   return 10'd718;
      6'd33:   return 10'd708;
      6'd34:   return 10'd697;
      6'd35:   return 10'd687;
      6'd36:   return 10'd678;
      6'd37:   return 10'd669;
      6'd38:   return 10'd660;
      6'd39:   return 10'd652;
      6'd40:   return 10'd644;
      6'd41:   return 10'd636;
      6'd42:   return 10'd628;
      6'd43:   return 10'd621;
      6'd44:   return 10'd614;
      6'd45:   return 10'd607;
      6'd46:   return 10'd601;
      6'd47:   return 10'd594;
      6'd48:   return 10'd588;
      6'd49:   return 10'd582;
      6'd50:   return 10'd576;
      6'd51:   return 10'd571;
      6'd52:   return 10'd565;
      6'd53:   return 10'd560;
      6'd54:   return 10'd555;
      6'd55:   return 10'd550;
      6'd56:   return 10'd545;
      6'd57:   return 10'd540;
      6'd58:   return 10'd536;
      6'd59:   return 10'd531;
      6'd60:   return 10'd527;
      6'd61:   return 10'd522;
      6'd62:   return 10'd518;
      6'd63:   return 10'd514;
      default: return 10'd0;
    endcase
  endfunction

endmodule
