// Front-end conditioning: baseline restoration, digital AGC, asperity
// detection and the 8-way FIR, at a fixed latency of 12 cycles that never
// stalls. The detector sits at stage 3 and the FIR result at stage 7, and the
// data waits five more cycles so that the guard before an asperity can still
// flag words that were taken before it was detected.
module kr_fe
  import kr_pkg::*;
#(
    parameter int unsigned FIR_TAPS = 12
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic     [       LANES-1:0][     ADC_W-1:0] adc_sample,
    input  logic                                        read_gate,
    input  logic                                        seq_rx_start,
    input  logic                                        seq_rx_replay,
    // verilator lint_off UNUSEDSIGNAL
    // the profile also carries the fields of other units
    input  profile_t                                    seq_rx_profile,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                        adapt_fe_replay_valid,
    input  logic     [       LANES-1:0][     ADC_W-1:0] adapt_fe_replay_sample,
    input  logic                                        adapt_fe_tap_valid,
    input  logic     [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] adapt_fe_tap,
    output logic                                        fe_eq_valid,
    output logic                                        fe_eq_first,
    output logic     [       LANES-1:0][      EQ_W-1:0] fe_eq_sample,
    output logic     [       LANES-1:0]                 fe_eq_erasure,
    output logic                                        fe_ta_flag,
    output logic     [       LANES-1:0][     ADC_W+1:0] fe_adapt_sample
);

  localparam int unsigned LATENCY = 12;
  localparam int unsigned FIR_STAGE = 7;
  localparam int unsigned DELAY = LATENCY - FIR_STAGE - 1;

  // Input select
  logic [LANES-1:0][ADC_W-1:0] in_sample_s0_q;
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sample_s0_q <= '0;
    end else begin
      in_sample_s0_q <= adapt_fe_replay_valid ? adapt_fe_replay_sample : adc_sample;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (seq_rx_start) begin
      active_q <= 1'b1;
    end
  end

  // Loop settings. The loop shifts and the amplitude are copied at a start to
  // keep the profile net away from the loop adders. No loop uses them before
  // the fourth edge after a start, so the copy is always in place.
  logic [3:0] base_shift_q;
  logic [3:0] agc_shift_q;
  logic [6:0] agc_amplitude_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_shift_q <= '0;
      agc_shift_q <= '0;
      agc_amplitude_q <= '0;
    end else if (seq_rx_start) begin
      base_shift_q <= seq_rx_profile.baseline_shift;
      agc_shift_q <= seq_rx_profile.agc_shift;
      agc_amplitude_q <= seq_rx_profile.agc_amplitude;
    end
  end

  // Valid and loop-update pipelines. A start clears the update bits of the
  // words in flight, so no word taken before it moves the reloaded loops.
  logic [LATENCY-1:0] valid_q;
  logic [3:0] update_q;
  logic in_valid;

  // Replay hold. The receiver is idle at a replay start, so the words still in
  // the pipeline, and the one leaving at the start, belong to no record and
  // are dropped. The read gate feeds no words from the start until it is seen
  // low after the replayed words, so that a replay record holds replayed words
  // only, even when a gate that the sequencer ignored stays high past them.
  logic replay_start;
  logic replay_wait_q;
  logic replay_hold_q;

  assign replay_start = seq_rx_start && seq_rx_replay;
  assign in_valid = adapt_fe_replay_valid || (read_gate && !replay_start && !replay_hold_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_wait_q <= 1'b0;
      replay_hold_q <= 1'b0;
    end else if (replay_start) begin
      replay_wait_q <= 1'b1;
      replay_hold_q <= 1'b1;
    end else begin
      if (adapt_fe_replay_valid) begin
        replay_wait_q <= 1'b0;
      end
      if (!replay_wait_q && !adapt_fe_replay_valid && !read_gate) begin
        replay_hold_q <= 1'b0;
      end
    end
  end

  // Record word count for the AGC preset. We count from the first valid word
  // rather than from the start, because a read starts two words after its
  // first word and a replay before its first word, and both must measure the
  // same record words.
  localparam int unsigned PRESET_SKIP_WORDS = (READ_LEAD_MAX_BITS + SM1_SEARCH_BITS) / LANES + 2;
  localparam int unsigned RECORD_COUNT_W = $clog2(PRESET_SKIP_WORDS + 1);

  logic [RECORD_COUNT_W-1:0] record_count_q;
  logic [3:0] preset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_count_q <= '0;
    end else if (!in_valid) begin
      record_count_q <= '0;
    end else if (record_count_q != RECORD_COUNT_W'(PRESET_SKIP_WORDS)) begin
      record_count_q <= record_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      preset_q <= '0;
    end else begin
      preset_q <= {
        preset_q[2:0], in_valid && (record_count_q == RECORD_COUNT_W'(PRESET_SKIP_WORDS))
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= '0;
      update_q <= '0;
    end else begin
      valid_q <= replay_start ? '0 : {valid_q[LATENCY-2:0], in_valid};
      if (seq_rx_start) begin
        update_q <= {3'b000, in_valid};
      end else begin
        update_q <= {update_q[2:0], in_valid && active_q};
      end
    end
  end

  // Record start marks. A READ's record begins with the word taken in the
  // first cycle of its gate and a REDECODE's with its first replay word. A
  // read starts two cycles after its first word, so the mark travels with
  // the word and is claimed at the output by the start that owns it, and the
  // words of an earlier gate still in flight never open the new record.
  logic gate_q;
  logic replay_q;
  logic [LATENCY-1:0] gate_first_q;
  logic [LATENCY-1:0] replay_first_q;
  logic first_armed_q;
  logic first_replay_q;
  logic out_take;
  logic first_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q         <= 1'b0;
      replay_q       <= 1'b0;
      gate_first_q   <= '0;
      replay_first_q <= '0;
    end else begin
      gate_q         <= read_gate;
      replay_q       <= adapt_fe_replay_valid;
      gate_first_q   <= {gate_first_q[LATENCY-2:0], read_gate && !gate_q};
      replay_first_q <= {replay_first_q[LATENCY-2:0], adapt_fe_replay_valid && !replay_q};
    end
  end

  assign out_take = valid_q[LATENCY-1] && !replay_start;
  assign first_take = out_take && first_armed_q &&
      (first_replay_q ? replay_first_q[LATENCY-1] : gate_first_q[LATENCY-1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_armed_q  <= 1'b0;
      first_replay_q <= 1'b0;
    end else if (seq_rx_start) begin
      first_armed_q  <= 1'b1;
      first_replay_q <= seq_rx_replay;
    end else if (first_take) begin
      first_armed_q <= 1'b0;
    end
  end

  // Baseline
  logic [LANES-1:0][ADC_W:0] base_agc_sample_s1;
  logic [ADC_W+3:0] base_ta_sum_s2;
  logic [ADC_W+3:0] base_ta_sum_s3;
  logic ta_loop_hold_s3;
  logic ta_out_flag;
  logic loop_update_s3;
  logic loop_held_s3;

  assign loop_update_s3 = update_q[3] && !ta_loop_hold_s3;
  assign loop_held_s3   = update_q[3] && ta_loop_hold_s3;

  kr_fe_baseline u_baseline (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (seq_rx_start),
      .shift             (base_shift_q),
      .in_sample_s0      (in_sample_s0_q),
      .update_s3         (loop_update_s3),
      .base_agc_sample_s1(base_agc_sample_s1),
      .base_ta_sum_s2    (base_ta_sum_s2),
      .base_ta_sum_s3    (base_ta_sum_s3)
  );

  // AGC
  logic [LANES-1:0][ADC_W+1:0] agc_fir_sample_s3;

  kr_fe_agc u_agc (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (seq_rx_start),
      .gain_init         (seq_rx_profile.agc_gain_init),
      .shift             (agc_shift_q),
      .amplitude         (agc_amplitude_q),
      .base_agc_sample_s1(base_agc_sample_s1),
      .loop_update_s3    (loop_update_s3),
      .loop_held_s3      (loop_held_s3),
      .preset_word_s3    (preset_q[3]),
      .agc_fir_sample_s3 (agc_fir_sample_s3)
  );

  // Asperity detector
  kr_fe_ta u_ta (
      .clk            (clk),
      .rst_n          (rst_n),
      .threshold      (seq_rx_profile.ta_threshold),
      .guard_before   (seq_rx_profile.ta_guard_before),
      .guard_after    (seq_rx_profile.ta_guard_after),
      .base_ta_sum_s2 (base_ta_sum_s2),
      .base_ta_sum_s3 (base_ta_sum_s3),
      .ta_loop_hold_s3(ta_loop_hold_s3),
      .ta_out_flag    (ta_out_flag)
  );

  // Equalizer
  logic [LANES-1:0][EQ_W-1:0] fir_out_sample_s7;

  kr_fe_fir #(
      .FIR_TAPS(FIR_TAPS)
  ) u_fir (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (seq_rx_start),
      .profile_tap       (seq_rx_profile.fir_tap),
      .adapt_fe_tap_valid(adapt_fe_tap_valid),
      .adapt_fe_tap      (adapt_fe_tap),
      .agc_fir_sample_s3 (agc_fir_sample_s3),
      .fir_out_sample_s7 (fir_out_sample_s7)
  );

  // Delay for the guard before
  logic [DELAY-1:0][LANES-1:0][EQ_W-1:0] delay_q;

  always_ff @(posedge clk) begin
    delay_q <= {delay_q[DELAY-2:0], fir_out_sample_s7};
  end

  // Output flops
  logic out_valid_q;
  logic out_first_q;
  logic out_flag_q;
  logic [LANES-1:0][EQ_W-1:0] out_sample_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_flag_q  <= 1'b0;
    end else begin
      out_valid_q <= out_take;
      out_first_q <= first_take;
      out_flag_q  <= out_take && ta_out_flag;
    end
  end

  always_ff @(posedge clk) begin
    out_sample_q <= delay_q[DELAY-1];
  end

  assign fe_eq_valid = out_valid_q;
  assign fe_eq_first = out_first_q;
  assign fe_eq_sample = out_sample_q;
  assign fe_eq_erasure = {LANES{out_flag_q}};
  assign fe_ta_flag = out_flag_q;
  assign fe_adapt_sample = agc_fir_sample_s3;

endmodule
