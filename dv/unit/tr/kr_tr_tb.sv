// Timing recovery on the plant: jittered sectors from every starting phase, asperities and resets
module kr_tr_tb #(
    parameter int FREQ_LIMIT    = 10240,
    parameter int PI_STEP_LIMIT = 16
);
  timeunit 1ps; timeprecision 1ps;

  import kr_pkg::*;

  localparam int CH_PERIOD = 2083;
  localparam int FE_LATENCY = 12;
  // The gate stays low for 12 cycles between reads, as at full rate, so that
  // a read starts while the last read's words are still in the Viterbi window
  localparam int READ_GAP = 11;
  localparam int EQ_TAPS = 12;
  localparam int EQ_LEAD = 3;
  localparam int HISTORY = 32;
  localparam int PREAMBLE_CYCLES = 40;
  localparam real PREAMBLE_TARGET = 0.03;
  localparam real SECTOR_TARGET = 0.05;
  localparam real SECTOR_SNR_DB[2] = '{36.0, 30.0};
  localparam int SWEEP_PHASES = 32;

  // Least-squares equalizer from the PW50 2.5 Lorentzian to the target below, 1/256
  localparam int EQ_TAP[EQ_TAPS] = '{-5, -6, 0, -158, 99, 533, 99, -159, 2, -8, -2, -3};
  localparam logic [TARGET_TAPS-1:0][TARGET_W-1:0] TARGET = {8'd240, 8'd224, 8'd0, 8'd32, 8'd16};

  logic clk;
  logic rst_n;
  logic read_gate;
  logic seq_rx_start;
  rx_cmd_t seq_rx_cmd;
  profile_t seq_rx_profile;
  logic [ZONE_FREQ_W-1:0] seq_rx_freq;
  logic seq_rx_freq_known;
  logic [ADC_W+2:0] acq_detect;
  logic tr_seq_freq_valid;
  logic [ZONE_FREQ_W-1:0] tr_seq_freq;
  logic fe_eq_valid;
  logic fe_eq_first;
  logic [LANES-1:0][EQ_W-1:0] fe_eq_sample;
  logic fe_ta_flag;
  logic [PI_W-1:0] pi_code;
  logic [LANES-1:0][ADC_W-1:0] adc_sample;
  logic tr_adapt_valid;
  logic [LANES-1:0] tr_adapt_decision;
  logic [LANES-1:0][EQ_W-1:0] tr_adapt_error;

  kr_plant #(
      .PI_STEP_LIMIT(PI_STEP_LIMIT)
  ) plant (
      .clk_ch    (clk),
      .read_gate (read_gate),
      .pi_code   (pi_code),
      .adc_sample(adc_sample)
  );

  kr_tr #(
      .FE_LATENCY(FE_LATENCY),
      .FREQ_LIMIT(FREQ_LIMIT)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .adc_sample       (adc_sample),
      .read_gate        (read_gate),
      .seq_rx_start     (seq_rx_start),
      .seq_rx_cmd       (seq_rx_cmd),
      .seq_rx_profile   (seq_rx_profile),
      .seq_rx_freq      (seq_rx_freq),
      .seq_rx_freq_known(seq_rx_freq_known),
      .fe_eq_valid      (fe_eq_valid),
      .fe_eq_first      (fe_eq_first),
      .fe_eq_sample     (fe_eq_sample),
      .fe_ta_flag       (fe_ta_flag),
      .pi_code          (pi_code),
      .tr_seq_freq_valid(tr_seq_freq_valid),
      .tr_seq_freq      (tr_seq_freq),
      .tr_adapt_valid   (tr_adapt_valid),
      .tr_adapt_decision(tr_adapt_decision),
      .tr_adapt_error   (tr_adapt_error)
  );

  initial begin
    clk = 1'b0;
    forever #(CH_PERIOD / 2) clk = ~clk;
  end

  //--------------------------------------------------------------------------
  // Stand-in equalizer with the front end's latency
  //--------------------------------------------------------------------------

  int raw_history[HISTORY];
  logic [LANES-1:0][EQ_W-1:0] eq_pipe[FE_LATENCY];

  function automatic logic [EQ_W-1:0] eq_of(input int sample);
    int sum;
    sum = 0;
    for (int i = 0; i < EQ_TAPS; i++) sum += EQ_TAP[i] * raw_history[sample+EQ_LEAD-i];
    sum = (sum + 128) >>> 8;
    if (sum > 127) sum = 127;
    if (sum < -128) sum = -128;
    return EQ_W'(sum);
  endfunction

  always @(posedge clk) begin
    logic [LANES-1:0][EQ_W-1:0] word;
    for (int i = 0; i < HISTORY - LANES; i++) raw_history[i] = raw_history[i+LANES];
    for (int i = 0; i < LANES; i++) begin
      raw_history[HISTORY-LANES+i] = int'(signed'(adc_sample[i]));
    end
    for (int i = 0; i < LANES; i++) word[i] = eq_of(HISTORY - 2 * LANES + i);
    for (int k = FE_LATENCY - 1; k > 1; k--) eq_pipe[k] <= eq_pipe[k-1];
    eq_pipe[1] <= word;
  end

  assign fe_eq_sample = eq_pipe[FE_LATENCY-1];

  // The valid, first-word mark and asperity flag come from the real front end
  // on the same ADC words, with the profile's detector settings. A replay
  // here plays the plant's words through the front end's replay input.
  logic fe_stand_valid;
  logic fe_stand_first;
  logic [LANES-1:0][EQ_W-1:0] fe_stand_sample;
  logic [LANES-1:0] fe_stand_erasure;

  kr_fe fe (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .adc_sample            (adc_sample),
      .read_gate             (read_gate && !seq_rx_cmd.replay),
      .seq_rx_start          (seq_rx_start),
      .seq_rx_replay         (seq_rx_cmd.replay),
      .seq_rx_profile        (seq_rx_profile),
      .adapt_fe_replay_valid (read_gate && seq_rx_cmd.replay),
      .adapt_fe_replay_sample(adc_sample),
      .adapt_fe_tap_valid    (1'b0),
      .adapt_fe_tap          ('0),
      .fe_eq_valid           (fe_stand_valid),
      .fe_eq_first           (fe_stand_first),
      .fe_eq_sample          (fe_stand_sample),
      .fe_eq_erasure         (fe_stand_erasure),
      .fe_ta_flag            (fe_ta_flag)
  );

  assign fe_eq_valid = fe_stand_valid;
  assign fe_eq_first = fe_stand_first;

  //--------------------------------------------------------------------------
  // Runs
  //--------------------------------------------------------------------------

  int errors;
  real worst_preamble;
  real worst_sector;
  int preamble_misses;
  bit trace;
  real one_phase;
  real one_ppm;
  real one_jitter;
  real one_snr;
  string test_name;

  // Per-cycle trace for bring-up, with +trace
  always @(posedge clk) begin
    if (trace && read_gate) begin
      $display(
          "  t %0t state %0d code %3d phase %0d integ %0d measured %0d err %0d pd %0d v %0d eff %0d",
          $time, dut.u_acq.state_q, pi_code, dut.u_loop.phase_q >> 12, dut.u_loop.integ_q,
          dut.word_phase, dut.u_loop.stage_d.error >>> 12, dut.pd_error, dut.pd_valid,
          dut.u_loop.code_effective);
    end
  end

  function automatic profile_t profile_default();
    profile_t profile;
    // The plusargs fill a whole integer and the fields take its low bits
    // verilator lint_off UNUSEDSIGNAL
    int unsigned override;
    // verilator lint_on UNUSEDSIGNAL
    profile                         = '0;
    profile.target                  = TARGET;
    // TIMING_ACQ and TIMING_TRK reset values
    profile.acq_kp_shift            = 4'd5;
    profile.acq_ki_shift            = 4'd9;
    profile.acq_bits                = 12'd128;
    profile.acq_detect              = 8'd100;
    profile.trk_kp_shift            = 4'd8;
    profile.trk_ki_shift            = 4'd14;
    profile.fallback_bits           = 12'd1024;
    // Front-end register defaults, for the asperity detector
    profile.fir_tap[FIR_TAPS_MAX/2] = 10'h100;
    profile.agc_gain_init           = 12'h100;
    profile.agc_shift               = 4'd6;
    profile.agc_amplitude           = 7'd64;
    profile.baseline_shift          = 4'd8;
    profile.ta_threshold            = 7'd100;
    profile.ta_guard_before         = 8'd8;
    profile.ta_guard_after          = 8'd8;
    // Bring-up overrides
    // Read into a plain integer first, because Verilator emits C++ that does
    // not compile for a plusarg read straight into a packed struct field.
    if ($value$plusargs("acq_kp=%d", override)) profile.acq_kp_shift = 4'(override);
    if ($value$plusargs("acq_ki=%d", override)) profile.acq_ki_shift = 4'(override);
    if ($value$plusargs("acq_bits=%d", override)) profile.acq_bits = 12'(override);
    return profile;
  endfunction

  // A replay starts before its first word, which the capture's read pipeline
  // gives four cycles later
  task automatic replay_lead();
    seq_rx_start = 1'b1;
    @(negedge clk);
    seq_rx_start = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  // Gate, then the start pulse in the cycle the sequencer would give it, and
  // the gate's fall after the given cycles
  task automatic gate_sector(input int cycles);
    @(negedge clk);
    if (seq_rx_cmd.replay) replay_lead();
    read_gate = 1'b1;
    @(negedge clk);
    @(negedge clk);
    seq_rx_start = !seq_rx_cmd.replay;
    @(negedge clk);
    seq_rx_start = 1'b0;
    repeat (cycles) @(negedge clk);
    read_gate = 1'b0;
  endtask

  task automatic read_sector(input real phase, input real ppm, input real jitter, input int cycles);
    plant.start_phase = phase;
    plant.freq_ppm    = ppm;
    plant.jitter_pct  = jitter;
    gate_sector(cycles);
    repeat (READ_GAP) @(negedge clk);
  endtask

  // Strength and hot check of the first words of a read by the rule of the
  // specification, for the start word that acquisition should take
  localparam int START_LIMIT = 10;
  localparam int ACQ_DETECT_DEFAULT = 100;
  int word_index;
  bit gate_seen;
  int word_strength[START_LIMIT];
  bit word_is_hot  [START_LIMIT];

  function automatic int expected_start();
    for (int n = 0; n < START_LIMIT; n++) begin
      if (word_strength[n] >= int'(acq_detect) && !word_is_hot[n]) return n;
    end
    return START_LIMIT;
  endfunction

  task automatic check_start(input string when);
    if (int'(dut.u_acq.start_word_q) != expected_start()) begin
      errors++;
      $error("%s: start word %0d, expected %0d (strengths %p, threshold %0d)", when,
             dut.u_acq.start_word_q, expected_start(), word_strength, acq_detect);
    end
  endtask

  task automatic preamble_run(input real phase, input real ppm);
    real rms;
    read_sector(phase, ppm, 0.0, PREAMBLE_CYCLES);
    check_start("preamble");
    if (trace) begin
      for (int w = 0; w < PREAMBLE_CYCLES; w++) begin
        $display("  word %2d  phase error %7.3f T", w, plant.phase_error(LANES * w));
      end
    end
    rms = plant.rms_phase_error(128, 191);
    $display("preamble  phase %6.3f T  offset %6.0f ppm  RMS over bits 128-191  %6.2f %% T", phase,
             ppm, 100.0 * rms);
    if (rms > worst_preamble) worst_preamble = rms;
    if (rms < 0.0 || rms >= PREAMBLE_TARGET) begin
      errors++;
      $error("preamble RMS %0.4f T at phase %0.3f, %0.0f ppm is not below %0.2f", rms, phase, ppm,
             PREAMBLE_TARGET);
    end
  endtask

  // Gain schedule against its rule: k is the largest with used >= step (2^k - 1),
  // the Kp shift min(acq + k, trk) and the Ki shift min(acq + 2 k, trk)
  int schedule_used;
  int schedule_checked;
  int schedule_changes;
  int schedule_mismatches;
  logic [3:0] schedule_last_kp;

  always @(posedge clk) begin
    int step;
    int k;
    int kp_expected;
    int ki_expected;
    if (!dut.use_track_gains) begin
      schedule_used = 0;
    end else begin
      if (dut.scheduled) begin
        step = int'(seq_rx_profile.acq_bits) / LANES;
        k = 0;
        while (k < 15 && schedule_used >= step * ((1 << (k + 1)) - 1)) k++;
        kp_expected = int'(seq_rx_profile.acq_kp_shift) + k;
        ki_expected = int'(seq_rx_profile.acq_ki_shift) + 2 * k;
        if (kp_expected > int'(seq_rx_profile.trk_kp_shift))
          kp_expected = seq_rx_profile.trk_kp_shift;
        if (ki_expected > int'(seq_rx_profile.trk_ki_shift))
          ki_expected = seq_rx_profile.trk_ki_shift;
        if (int'(dut.kp_shift) != kp_expected || int'(dut.ki_shift) != ki_expected) begin
          if (schedule_mismatches < 4) begin
            $display("schedule  %0d used errors: shifts %0d %0d, expected %0d %0d", schedule_used,
                     dut.kp_shift, dut.ki_shift, kp_expected, ki_expected);
          end
          schedule_mismatches++;
        end
        if (schedule_checked > 0 && dut.kp_shift != schedule_last_kp) schedule_changes++;
        schedule_last_kp = dut.kp_shift;
        schedule_checked++;
      end
      if (dut.error_used) schedule_used++;
    end
  end

  task automatic sector_run(input real phase, input real ppm, input real jitter, input real snr_db,
                            input bit check_preamble = 1'b1);
    real rms;
    real preamble_rms;
    plant.awgn_on = snr_db > 0.0;
    plant.snr_db = snr_db;
    schedule_checked = 0;
    schedule_changes = 0;
    schedule_mismatches = 0;
    read_sector(phase, ppm, jitter, SECTOR_CYCLES + 8);
    plant.awgn_on = 1'b0;
    check_start("sector");
    preamble_rms = plant.rms_phase_error(128, 191);
    if (preamble_rms > worst_preamble) worst_preamble = preamble_rms;
    if (preamble_rms >= PREAMBLE_TARGET) preamble_misses++;
    if (preamble_rms < 0.0 || (check_preamble && preamble_rms >= PREAMBLE_TARGET)) begin
      errors++;
      $error("preamble RMS %0.4f T at phase %0.4f, %0.0f ppm is not below %0.2f", preamble_rms,
             phase, ppm, PREAMBLE_TARGET);
    end
    $display("schedule  %0d cycles checked, %0d Kp shift changes, %0d mismatches",
             schedule_checked, schedule_changes, schedule_mismatches);
    if (schedule_mismatches != 0 || schedule_changes < 2) begin
      errors++;
      $error("the gain schedule did not follow its rule through the sector");
    end
    rms = plant.rms_phase_error(PREAMBLE_BITS, SECTOR_BITS - 1);
    if (trace) begin
      for (int w = 0; w < SECTOR_CYCLES; w += 64) begin
        $display("  word %4d  phase error %7.3f T", w, plant.phase_error(LANES * w));
      end
    end
    if (rms > worst_sector) worst_sector = rms;
    $display(
        "sector    phase %7.4f T  offset %6.0f ppm  jitter %3.1f %%  SNR %4.1f dB  RMS bits 128-191 %5.2f %% T, bits %0d-%0d %5.2f %% T",
        phase, ppm, jitter, snr_db, 100.0 * preamble_rms, PREAMBLE_BITS, SECTOR_BITS - 1,
        100.0 * rms);
    if (rms < 0.0 || rms >= SECTOR_TARGET) begin
      errors++;
      $error("sector RMS %0.4f T is not below %0.2f", rms, SECTOR_TARGET);
    end
  endtask


  //--------------------------------------------------------------------------
  // Use case 3: jittered reads from each starting phase at both offset limits
  //--------------------------------------------------------------------------

  // Every read is its own playback, so the plant gives it its own jitter and
  // noise. A point's figure is the RMS over the window of the error taken over
  // all its reads, so each read's squares and sample count are summed.
  localparam real UC3_JITTER_PCT = 2.0;
  localparam real UC3_SNR_DB = 30.0;
  localparam int UC3_DRAWS = 16;
  localparam int UC3_ACROSS = 24;
  localparam real UC3_NEAR_HALF[4] = '{0.49, 0.495, 0.499, 0.4999};
  localparam int UC3_PHASES = UC3_ACROSS + 2 * $size(UC3_NEAR_HALF);
  localparam int ACQ_FIRST_BIT = 128;
  localparam int ACQ_LAST_BIT = 191;

  // Lock rule of the timing-recovery specification
  localparam int LOCK_WINDOW = 1024;
  localparam real LOCK_RMS = 0.10;
  localparam int SLIP_WINDOW = 64;
  localparam real SLIP_LIMIT = 0.5;
  localparam int GRID_BITS = 16;

  typedef struct {
    real acq_square;
    int  acq_count;
    real track_square;
    int  track_count;
    real worst_window;
    real worst_mean;
  } uc3_read_t;

  int uc3_file;
  int uc3_points;
  int uc3_reads;
  int uc3_high_reads;
  int uc3_lost_reads;

  function automatic real uc3_phase(input int index);
    if (index < UC3_ACROSS) return -0.5 + index / real'(UC3_ACROSS);
    if (index < UC3_ACROSS + $size(UC3_NEAR_HALF)) return UC3_NEAR_HALF[index-UC3_ACROSS];
    return -UC3_NEAR_HALF[index-UC3_ACROSS-$size(UC3_NEAR_HALF)];
  endfunction

  // Squares over the two spans, and the lock rule on the error against the
  // bit grid that the loop held over the last preamble bits
  function automatic uc3_read_t uc3_figures();
    uc3_read_t figures;
    real offset[$];
    real grid_sum;
    int grid_count;
    real shift;
    real square_sum[$];
    real error_sum[$];
    int samples;

    figures = '{0.0, 0, 0.0, 0, 0.0, 0.0};
    grid_sum = 0.0;
    grid_count = 0;
    samples = plant.recorded_samples();
    for (int sample = 0; sample < samples; sample ++) begin
      real position;
      real error;
      position = plant.sample_position(sample);
      error = plant.phase_error(sample);
      if (position >= ACQ_FIRST_BIT && position < ACQ_LAST_BIT + 1) begin
        figures.acq_square += error * error;
        figures.acq_count++;
      end
      if (position >= PREAMBLE_BITS - GRID_BITS && position < PREAMBLE_BITS) begin
        grid_sum += position - (sample - plant.gate_offset + 0.5);
        grid_count++;
      end
      if (position >= PREAMBLE_BITS && position < SECTOR_BITS) begin
        figures.track_square += error * error;
        figures.track_count++;
        offset.push_back(position - (sample - plant.gate_offset + 0.5));
      end
    end

    shift = grid_count > 0 ? $floor(grid_sum / grid_count + 0.5) : 0.0;
    square_sum.push_back(0.0);
    error_sum.push_back(0.0);
    foreach (offset[i]) begin
      real error;
      error = offset[i] - shift;
      square_sum.push_back(square_sum[i] + error * error);
      error_sum.push_back(error_sum[i] + error);
    end
    for (int i = LOCK_WINDOW; i <= offset.size(); i++) begin
      real rms;
      rms = $sqrt((square_sum[i] - square_sum[i-LOCK_WINDOW]) / LOCK_WINDOW);
      if (rms > figures.worst_window) figures.worst_window = rms;
    end
    for (int i = SLIP_WINDOW; i <= offset.size(); i++) begin
      real mean;
      mean = (error_sum[i] - error_sum[i-SLIP_WINDOW]) / SLIP_WINDOW;
      if (mean < 0.0) mean = -mean;
      if (mean > figures.worst_mean) figures.worst_mean = mean;
    end
    return figures;
  endfunction

  task automatic uc3_point(input int index, input real ppm);
    real phase;
    real acq_square;
    int  acq_count;
    real track_square;
    int  track_count;
    real acq_worst;
    real track_worst;
    real acq_rms;
    real track_rms;
    int  high_reads;
    int  lost_reads;

    phase = uc3_phase(index);
    acq_square = 0.0;
    acq_count = 0;
    track_square = 0.0;
    track_count = 0;
    acq_worst = 0.0;
    track_worst = 0.0;
    high_reads = 0;
    lost_reads = 0;
    plant.awgn_on = 1'b1;
    plant.snr_db = UC3_SNR_DB;
    for (int draw = 0; draw < UC3_DRAWS; draw++) begin
      uc3_read_t figures;
      real read_acq;
      real read_track;
      bit lost;
      read_sector(phase, ppm, UC3_JITTER_PCT, SECTOR_CYCLES + 8);
      check_start("uc3");
      figures = uc3_figures();
      if (figures.acq_count == 0 || figures.track_count == 0) begin
        errors++;
        $error("uc3 read at phase %0.4f, %0.0f ppm, draw %0d has no samples in a span", phase, ppm,
               draw);
        continue;
      end
      read_acq = $sqrt(figures.acq_square / figures.acq_count);
      read_track = $sqrt(figures.track_square / figures.track_count);
      lost = figures.worst_window > LOCK_RMS || figures.worst_mean > SLIP_LIMIT;
      acq_square += figures.acq_square;
      acq_count += figures.acq_count;
      track_square += figures.track_square;
      track_count += figures.track_count;
      if (read_acq > acq_worst) acq_worst = read_acq;
      if (read_track > track_worst) track_worst = read_track;
      if (read_acq >= PREAMBLE_TARGET) high_reads++;
      if (lost) lost_reads++;
      $display(
          "uc3 read   phase %7.4f T  offset %6.0f ppm  draw %2d  bits 128-191 %5.2f %% T  bits 192-%0d %5.2f %% T  worst 1,024 %5.2f %% T  worst mean of 64 %5.3f T",
          phase, ppm, draw, 100.0 * read_acq, SECTOR_BITS - 1, 100.0 * read_track,
          100.0 * figures.worst_window, figures.worst_mean);
      if (uc3_file != 0) begin
        $fwrite(uc3_file, "read %0d %0.4f %0.0f %0d %0.9e %0d %0.9e %0d %0.6f %0.6f\n", index,
                phase, ppm, draw, figures.acq_square, figures.acq_count, figures.track_square,
                figures.track_count, figures.worst_window, figures.worst_mean);
      end
      if (lost) begin
        errors++;
        $error("uc3 read at phase %0.4f, %0.0f ppm, draw %0d lost lock", phase, ppm, draw);
      end
      if (read_track >= SECTOR_TARGET) begin
        errors++;
        $error("uc3 read at phase %0.4f, %0.0f ppm, draw %0d: RMS %0.4f T through the sector",
               phase, ppm, draw, read_track);
      end
    end
    plant.awgn_on = 1'b0;

    acq_rms = acq_count > 0 ? $sqrt(acq_square / acq_count) : -1.0;
    track_rms = track_count > 0 ? $sqrt(track_square / track_count) : -1.0;
    if (acq_rms > worst_preamble) worst_preamble = acq_rms;
    if (track_rms > worst_sector) worst_sector = track_rms;
    uc3_points++;
    uc3_reads += UC3_DRAWS;
    uc3_high_reads += high_reads;
    uc3_lost_reads += lost_reads;
    $display(
        "uc3 point  phase %7.4f T  offset %6.0f ppm  %0d reads  bits 128-191 %5.2f %% T (per read worst %5.2f %% T, %0d at 3 %% T or more)  bits 192-%0d %5.2f %% T (per read worst %5.2f %% T)  %0d lost lock",
        phase, ppm, UC3_DRAWS, 100.0 * acq_rms, 100.0 * acq_worst, high_reads, SECTOR_BITS - 1,
        100.0 * track_rms, 100.0 * track_worst, lost_reads);
    if (acq_rms < 0.0 || acq_rms >= PREAMBLE_TARGET) begin
      errors++;
      $error("uc3 RMS %0.4f T over bits 128-191 at phase %0.4f, %0.0f ppm is not below %0.2f",
             acq_rms, phase, ppm, PREAMBLE_TARGET);
    end
    if (track_rms < 0.0 || track_rms >= SECTOR_TARGET) begin
      errors++;
      $error("uc3 RMS %0.4f T through the sector at phase %0.4f, %0.0f ppm is not below %0.2f",
             track_rms, phase, ppm, SECTOR_TARGET);
    end
  endtask

  // The phases are split over several tests, group g of n taking every n-th
  // phase from g
  task automatic uc3_test();
    int group;
    int groups;
    string out;
    if (!$value$plusargs("uc3_group=%d", group)) group = 0;
    if (!$value$plusargs("uc3_groups=%d", groups)) groups = 1;
    uc3_file = 0;
    if ($value$plusargs("out=%s", out)) begin
      uc3_file = $fopen({out, "/uc3_reads.txt"}, "w");
      if (uc3_file == 0) $fatal(1, "cannot open %s/uc3_reads.txt", out);
      $fwrite(uc3_file, "group %0d %0d\n", group, groups);
    end
    for (int index = group; index < UC3_PHASES; index += groups) begin
      uc3_point(index, 2000.0);
      uc3_point(index, -2000.0);
    end
    if (uc3_file != 0) begin
      $fwrite(uc3_file, "end %0d %0d\n", uc3_points, uc3_reads);
      $fclose(uc3_file);
    end
    $display(
        "uc3 group %0d of %0d: %0d points of %0d reads, worst RMS over bits 128-191 %0.2f %% T, through the sector %0.2f %% T, %0d of %0d reads at 3 %% T or more, %0d lost lock",
        group, groups, uc3_points, UC3_DRAWS, 100.0 * worst_preamble, 100.0 * worst_sector,
        uc3_high_reads, uc3_reads, uc3_lost_reads);
    if (uc3_points == 0) begin
      errors++;
      $error("uc3 group %0d of %0d holds no phase", group, groups);
    end
  endtask


  //--------------------------------------------------------------------------
  // Asperity over the acquisition windows
  //--------------------------------------------------------------------------

  localparam int ASPERITY_START = 40;
  localparam int ASPERITY_BITS = 1000;
  localparam int MARK2_FIRST = 1368;
  localparam int DATA1_FIRST = 1392;

  bit watch;
  int watch_cycle;
  int flag_first;
  int flag_last;
  int fallback_first;
  int track_first;
  int flagged_loads;
  int fallback_jumps;
  int integ_last;

  always @(posedge clk) begin
    if (watch) begin
      if (fe_ta_flag) begin
        if (flag_first < 0) flag_first = watch_cycle;
        flag_last = watch_cycle;
        if (dut.integ_load || dut.phase_load) flagged_loads++;
      end
      if (dut.loop_track && !dut.use_track_gains && fallback_first < 0) begin
        fallback_first = watch_cycle;
        if (int'(dut.integrator) != integ_last) fallback_jumps++;
      end
      integ_last = int'(dut.integrator);
      if (dut.use_track_gains && track_first < 0) track_first = watch_cycle;
      watch_cycle++;
    end
  end

  // Bit slips from the first bit of a span: consecutive samples whose bits
  // are not one apart
  function automatic int slips_from(input int first_bit);
    int count;
    count = 0;
    for (int sample = 0; sample + 1 < plant.recorded_samples(); sample ++) begin
      real here;
      real next;
      here = $floor(plant.sample_position(sample));
      next = $floor(plant.sample_position(sample + 1));
      if (here >= real'(first_bit) && next - here != 1.0) count++;
    end
    return count;
  endfunction

  task automatic asperity_run(input real phase, input real ppm);
    real rms_data;
    real rms_mark;
    real rms_after;
    int  slips;
    plant.asperity_on     = 1'b1;
    plant.asperity_start  = ASPERITY_START;
    plant.asperity_length = ASPERITY_BITS;
    plant.asperity_amp    = 1.0;
    plant.asperity_decay  = 0.0;
    flag_first            = -1;
    flag_last             = -1;
    fallback_first        = -1;
    fallback_jumps        = 0;
    track_first           = -1;
    flagged_loads         = 0;
    watch_cycle           = 0;
    watch                 = 1'b1;
    read_sector(phase, ppm, 0.0, SECTOR_CYCLES + 8);
    watch             = 1'b0;
    plant.asperity_on = 1'b0;

    rms_mark          = plant.rms_phase_error(MARK2_FIRST, DATA1_FIRST - 1);
    rms_after         = plant.rms_phase_error(DATA1_FIRST, DATA1_FIRST + 255);
    rms_data          = plant.rms_phase_error(DATA1_FIRST, SECTOR_BITS - 1);
    slips             = slips_from(DATA1_FIRST);
    $display("asperity  phase %6.3f T  offset %6.0f ppm  bits %0d-%0d", phase, ppm, ASPERITY_START,
             ASPERITY_START + ASPERITY_BITS - 1);
    $display("          flag cycles %0d-%0d after the gate, fallback from %0d, tracking from %0d",
             flag_first, flag_last, fallback_first, track_first);
    $display("          RMS over SM2 (bits %0d-%0d) %6.2f %% T, bits %0d-%0d %6.2f %% T",
             MARK2_FIRST, DATA1_FIRST - 1, 100.0 * rms_mark, DATA1_FIRST, DATA1_FIRST + 255,
             100.0 * rms_after);
    $display("          RMS over bits %0d-%0d %6.2f %% T, %0d bit slips", DATA1_FIRST,
             SECTOR_BITS - 1, 100.0 * rms_data, slips);
    if (flag_first < 0) begin
      errors++;
      $error("the asperity was never flagged");
    end
    if (flagged_loads != 0) begin
      errors++;
      $error("%0d steps or frequency loads while the flag was set", flagged_loads);
    end
    // Fewer than 8 fitted words: the loop falls back, keeping the fit's phase
    // and, with no zone frequency known, the fit's frequency
    if (fallback_first < 0 || fallback_jumps != 0) begin
      errors++;
      $error("no fallback from the short fit, or its frequency was not kept");
    end
    if (rms_data < 0.0 || rms_data >= SECTOR_TARGET) begin
      errors++;
      $error("RMS %0.4f T from SM2 on is not below %0.2f", rms_data, SECTOR_TARGET);
    end
    if (slips != 0) begin
      errors++;
      $error("%0d bit slips from SM2 on", slips);
    end
  endtask

  //--------------------------------------------------------------------------
  // Back-to-back records with different targets
  //--------------------------------------------------------------------------

  // Read A on a mis-set target (16, 24, 0, -24, -8), then at full rate read B
  // on the equalizer's target, with A's gate low for 1 to 12 cycles. Every
  // word on the adaptation port must carry the decisions of a window on its
  // own record's target and the error against that target, and B must track.
  localparam logic [TARGET_TAPS-1:0][TARGET_W-1:0] MIS_SET_TARGET = {
    8'hF8, 8'hE8, 8'h00, 8'h18, 8'h10
  };
  localparam int LOW_MIN = 1;
  localparam int LOW_MAX = 12;
  localparam int PORT_DELAY = VITERBI_LATENCY + 1;
  localparam int LINE_DEPTH = PORT_DELAY + 2;
  localparam int WINDOW_SAMPLES = 3 * LANES;
  localparam int FIRST_WORDS = 64;

  typedef logic [TARGET_TAPS-1:0][TARGET_W-1:0] target_t;

  // Words into timing recovery, with the target of their record
  logic [LANES-1:0][EQ_W-1:0] line_sample[LINE_DEPTH];
  bit line_valid[LINE_DEPTH];
  bit line_first[LINE_DEPTH];
  target_t line_target[LINE_DEPTH];
  target_t started_target;
  target_t record_target;
  logic [LANES-1:0] port_before;
  bit b2b_on;
  int port_words;
  int decision_errors;
  int error_errors;
  int record_words;
  int first_seen;
  int discriminating;

  // Decisions of a window by the rule of the specification: 16 states, the
  // newest bit in bit 0, ties to a dropped 0 and to the lowest end state
  function automatic logic [LANES-1:0] window_decisions(input int sample[WINDOW_SAMPLES],
                                                        input target_t target);
    longint metric[16];
    longint next_metric[16];
    bit choice[WINDOW_SAMPLES][16];
    logic [WINDOW_SAMPLES-1:0] bits;
    int state;
    longint best;
    metric = '{default: 0};
    for (int k = 0; k < WINDOW_SAMPLES; k++) begin
      for (int t = 0; t < 16; t++) begin
        longint candidate[2];
        for (int dropped = 0; dropped < 2; dropped++) begin
          int previous;
          int ideal;
          previous = (t >> 1) | (dropped << 3);
          ideal = int'(signed'(target[0])) * (2 * (t & 1) - 1);
          for (int m = 0; m < 4; m++) begin
            ideal += int'(signed'(target[m+1])) * (2 * ((previous >> m) & 1) - 1);
          end
          candidate[dropped] = metric[previous] + longint'((sample[k] - ideal) * (sample[k] - ideal));
        end
        choice[k][t]   = candidate[1] < candidate[0];
        next_metric[t] = choice[k][t] ? candidate[1] : candidate[0];
      end
      metric = next_metric;
    end
    state = 0;
    best  = metric[0];
    for (int t = 1; t < 16; t++) begin
      if (metric[t] < best) begin
        best  = metric[t];
        state = t;
      end
    end
    for (int k = WINDOW_SAMPLES - 1; k >= 0; k--) begin
      bits[k] = state[0];
      state   = (state >> 1) | (int'(choice[k][state]) << 3);
    end
    return bits[2*LANES-1:LANES];
  endfunction

  // Slicer error of a lane against the target, from the word's decisions and
  // the four bits the port carried before it
  function automatic int slicer_reference(input int sample, input logic [LANES-1:0] decision,
                                          input logic [LANES-1:0] previous, input int lane,
                                          input target_t target);
    logic [LANES+3:0] bits;
    int ideal;
    int error;
    bits  = {decision, previous[LANES-1:LANES-4]};
    ideal = 0;
    for (int m = 0; m < TARGET_TAPS; m++) begin
      ideal += int'(signed'(target[m])) * (bits[lane+4-m] ? 1 : -1);
    end
    error = sample - ideal;
    if (error > 127) error = 127;
    if (error < -128) error = -128;
    return error;
  endfunction

  task automatic back_to_back_test();
    real rms_first;
    real rms_second;
    real worst_second;
    int  firsts_before;

    worst_second = 0.0;
    port_words = 0;
    decision_errors = 0;
    error_errors = 0;
    record_words = 0;
    first_seen = 0;
    discriminating = 0;
    b2b_on = 1'b1;
    seq_rx_freq = '0;
    seq_rx_freq_known = 1'b0;
    plant.awgn_on = 1'b1;
    plant.snr_db = 30.0;
    plant.jitter_pct = 2.0;
    for (int low = LOW_MIN; low <= LOW_MAX; low++) begin
      firsts_before = first_seen;

      // Read A on the mis-set target
      seq_rx_profile.target = MIS_SET_TARGET;
      plant.start_phase = 0.25;
      plant.freq_ppm = 2000.0;
      gate_sector(SECTOR_CYCLES + 8);
      rms_first = plant.rms_phase_error(PREAMBLE_BITS, SECTOR_BITS - 1);
      repeat (low - 1) @(negedge clk);

      // Read B, its gate 16 bits before the preamble
      seq_rx_profile.target = TARGET;
      plant.start_phase = -0.125;
      gate_sector(SECTOR_CYCLES + 8);
      rms_second = plant.rms_phase_error(PREAMBLE_BITS, SECTOR_BITS - 1);
      repeat (READ_GAP) @(negedge clk);
      if (rms_second > worst_second) worst_second = rms_second;

      $display(
          "b2b       low %2d cycles: A on the mis-set target %5.2f %% T, B %5.2f %% T over bits %0d-%0d",
          low, 100.0 * rms_first, 100.0 * rms_second, PREAMBLE_BITS, SECTOR_BITS - 1);
      if (rms_second < 0.0 || rms_second >= SECTOR_TARGET) begin
        errors++;
        $error("read B after a low time of %0d cycles: RMS %0.4f T is not below %0.2f", low,
               rms_second, SECTOR_TARGET);
      end
      if (first_seen != firsts_before + 2) begin
        errors++;
        $error("low time %0d: %0d first words on the adaptation port, expected 2", low,
               first_seen - firsts_before);
      end
    end
    b2b_on = 1'b0;
    plant.awgn_on = 1'b0;
    plant.jitter_pct = 0.0;

    $display(
        "b2b       %0d port words: %0d with other decisions, %0d lanes with another error; %0d of B's first %0d words decide otherwise on A's target; worst B %0.2f %% T",
        port_words, decision_errors, error_errors, discriminating,
        FIRST_WORDS * (LOW_MAX - LOW_MIN + 1), 100.0 * worst_second);
    if (decision_errors != 0 || error_errors != 0) begin
      errors++;
      $error("words on the adaptation port not decided on their own record's target");
    end
    if (port_words < 2 * (LOW_MAX - LOW_MIN + 1) * (SECTOR_CYCLES - 64)) begin
      errors++;
      $error("only %0d words on the adaptation port", port_words);
    end
  endtask

  //--------------------------------------------------------------------------
  // Reset in the middle of a sector
  //--------------------------------------------------------------------------

  localparam int TRACE_CYCLES = SECTOR_CYCLES + 16;
  localparam int RESET_AT = 2000;
  localparam int RESET_CYCLES = 16;
  // The stand-in equalizer's first words of a read still hold raw samples
  // from before the gate, which differ between the two runs, so the
  // adaptation words are compared from the third word of the read on
  localparam int ADAPT_CLEAN = FE_LATENCY + VITERBI_LATENCY + 4;

  typedef struct packed {
    logic [PI_W-1:0]            code;
    logic                       valid;
    logic [LANES-1:0]           decision;
    logic [LANES-1:0][EQ_W-1:0] error;
  } trace_t;

  trace_t trace_fresh [TRACE_CYCLES];
  trace_t trace_again [TRACE_CYCLES];
  int     trace_slot;
  int     trace_cycle;

  always @(posedge clk) begin
    trace_t now;
    now = '{pi_code, tr_adapt_valid, tr_adapt_decision, tr_adapt_error};
    if (trace_slot > 0 && trace_cycle < TRACE_CYCLES) begin
      if (trace_slot == 1) trace_fresh[trace_cycle] = now;
      else trace_again[trace_cycle] = now;
      trace_cycle++;
    end
  end

  // Outputs of a unit at rest: no adaptation word, the code holding
  task automatic expect_idle(input string when, input logic [PI_W-1:0] code);
    if (tr_adapt_valid !== 1'b0 || pi_code !== code) begin
      errors++;
      $error("%s: tr_adapt_valid %b, pi_code %0d (expected %0d)", when, tr_adapt_valid, pi_code,
             code);
    end
  endtask

  task automatic reset_mid_test(input real phase, input real ppm);
    real rms_fresh[2];
    real rms_again[2];
    int code_mismatch;
    int adapt_mismatch;
    int first_mismatch;
    int last_mismatch;

    // Fresh unit, traced from the cycle its gate rises as below
    plant.start_phase = phase;
    plant.freq_ppm    = ppm;
    @(negedge clk);
    trace_cycle = 0;
    trace_slot  = 1;
    read_gate   = 1'b1;
    @(negedge clk);
    @(negedge clk);
    seq_rx_start = 1'b1;
    @(negedge clk);
    seq_rx_start = 1'b0;
    repeat (SECTOR_CYCLES + 8) @(negedge clk);
    read_gate = 1'b0;
    repeat (READ_GAP) @(negedge clk);
    trace_slot   = 0;
    rms_fresh[0] = plant.rms_phase_error(128, 191);
    rms_fresh[1] = plant.rms_phase_error(PREAMBLE_BITS, SECTOR_BITS - 1);

    // Another sector, cut by a reset while it tracks
    plant.start_phase = -phase;
    plant.freq_ppm    = -ppm;
    @(negedge clk);
    read_gate = 1'b1;
    @(negedge clk);
    @(negedge clk);
    seq_rx_start = 1'b1;
    @(negedge clk);
    seq_rx_start = 1'b0;
    repeat (RESET_AT) @(negedge clk);
    $display("reset     at cycle %0d of a sector, pi_code %0d, tr_adapt_valid %b", RESET_AT,
             pi_code, tr_adapt_valid);
    rst_n     = 1'b0;
    read_gate = 1'b0;
    #1;
    expect_idle("reset asserted", '0);
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      expect_idle("in reset", '0);
    end

    // The next sector's gate rises in the first cycle after the reset
    plant.start_phase = phase;
    plant.freq_ppm    = ppm;
    trace_cycle       = 0;
    trace_slot        = 2;
    rst_n             = 1'b1;
    read_gate         = 1'b1;
    @(negedge clk);
    expect_idle("first cycle after reset", '0);
    @(negedge clk);
    expect_idle("second cycle after reset", '0);
    seq_rx_start = 1'b1;
    @(negedge clk);
    seq_rx_start = 1'b0;
    repeat (SECTOR_CYCLES + 8) @(negedge clk);
    read_gate = 1'b0;
    repeat (READ_GAP) @(negedge clk);
    trace_slot = 0;
    rms_again[0] = plant.rms_phase_error(128, 191);
    rms_again[1] = plant.rms_phase_error(PREAMBLE_BITS, SECTOR_BITS - 1);

    // Every code and every adaptation word as in the fresh run
    code_mismatch = 0;
    adapt_mismatch = 0;
    first_mismatch = -1;
    last_mismatch = -1;
    for (int cycle = 0; cycle < TRACE_CYCLES; cycle++) begin
      if (trace_fresh[cycle].code !== trace_again[cycle].code) code_mismatch++;
      if (cycle >= ADAPT_CLEAN && (trace_fresh[cycle].valid !== trace_again[cycle].valid ||
                                   (trace_fresh[cycle].valid && trace_fresh[cycle] !== trace_again[cycle])))
        adapt_mismatch++;
      if (trace_fresh[cycle] !== trace_again[cycle]) begin
        if (first_mismatch < 0) first_mismatch = cycle;
        last_mismatch = cycle;
      end
    end
    $display("reset     fresh sector: RMS bits 128-191 %6.2f %% T, bits %0d-%0d %6.2f %% T",
             100.0 * rms_fresh[0], PREAMBLE_BITS, SECTOR_BITS - 1, 100.0 * rms_fresh[1]);
    $display("reset     after reset:  RMS bits 128-191 %6.2f %% T, bits %0d-%0d %6.2f %% T",
             100.0 * rms_again[0], PREAMBLE_BITS, SECTOR_BITS - 1, 100.0 * rms_again[1]);
    $display(
        "reset     %0d cycles: %0d codes differ, %0d adaptation words from cycle %0d differ (any: %0d to %0d)",
        TRACE_CYCLES, code_mismatch, adapt_mismatch, ADAPT_CLEAN, first_mismatch, last_mismatch);
    if (code_mismatch != 0 || adapt_mismatch != 0) begin
      errors++;
      $error("the sector after the reset differs from the fresh one");
    end
    if (rms_fresh[0] != rms_again[0] || rms_fresh[1] != rms_again[1]) begin
      errors++;
      $error("the figures after the reset differ from the fresh ones");
    end
  endtask

  //--------------------------------------------------------------------------
  // Zone frequency: write-back after a read in lock, start from it, none
  // after a replay or a lost estimate
  //--------------------------------------------------------------------------

  // The integrator holds minus the code's drift in 1/4096 codes per cycle,
  // and an offset of ppm drifts the code by ppm x 1e-6 x 8 x 128 codes per
  // cycle. The written value must match the plant's offset to 50 ppm.
  localparam real INTEG_PER_PPM = 1.0e-6 * LANES * 128.0 * 4096.0;
  localparam real FREQ_TOLERANCE_PPM = 50.0;

  int writebacks;
  logic signed [ZONE_FREQ_W-1:0] writeback_value;

  always @(posedge clk) begin
    if (tr_seq_freq_valid === 1'b1) begin
      writebacks++;
      writeback_value = signed'(tr_seq_freq);
    end
  end

  task automatic expect_writebacks(input string when, input int count, input real ppm);
    real seen_ppm;
    seen_ppm = -real'(writeback_value) / INTEG_PER_PPM;
    $display("zone      %s: %0d write-backs, last %0d (%0.1f ppm against %0.1f)", when, writebacks,
             writeback_value, seen_ppm, ppm);
    if (writebacks != count) begin
      errors++;
      $error("%s: %0d write-backs, expected %0d", when, writebacks, count);
    end
    if (count > 0 && (seen_ppm - ppm > FREQ_TOLERANCE_PPM || ppm - seen_ppm > FREQ_TOLERANCE_PPM)) begin
      errors++;
      $error("%s: written frequency %0.1f ppm, plant %0.1f ppm", when, seen_ppm, ppm);
    end
  endtask

  // Start threshold met exactly. Two reads from reset see the same words up
  // to the first step, and the second takes the first read's start word
  // strength as its threshold, which that word meets with equality.
  task automatic detect_test();
    int first;
    for (int p = 0; p < 4; p++) begin
      rst_n = 1'b0;
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      repeat (4) @(negedge clk);
      acq_detect = (ADC_W + 3)'(ACQ_DETECT_DEFAULT);
      seq_rx_profile.acq_detect = 8'(acq_detect);
      read_sector(-0.5 + p / 4.0, 2000.0, 0.0, PREAMBLE_CYCLES);
      check_start("default threshold");
      first = expected_start();
      rst_n = 1'b0;
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      repeat (4) @(negedge clk);
      acq_detect = (ADC_W + 3)'(word_strength[first]);
      seq_rx_profile.acq_detect = 8'(acq_detect);
      read_sector(-0.5 + p / 4.0, 2000.0, 0.0, PREAMBLE_CYCLES);
      $display("detect    phase %6.3f T: start word %0d at threshold %0d, word %0d at %0d",
               -0.5 + p / 4.0, first, ACQ_DETECT_DEFAULT, dut.u_acq.start_word_q, acq_detect);
      check_start("threshold met exactly");
      if (expected_start() != first) begin
        errors++;
        $error("the second read did not repeat the first one's words");
      end
    end
    acq_detect = (ADC_W + 3)'(ACQ_DETECT_DEFAULT);
    seq_rx_profile.acq_detect = 8'(acq_detect);
  endtask

  // Half-bit kicks of a fallback pull-in, counted per read
  int kicks;

  always @(posedge clk) begin
    if (seq_rx_start) kicks = 0;
    else if (dut.kick === 1'b1) kicks++;
  end

  // Fallback reads from the whole range of starting phases, the preamble and
  // SM1 covered by an asperity. A pull-in that ends in the false lock point
  // near half a bit must be kicked out of it, once.
  task automatic kick_test();
    real rms_data;
    seq_rx_freq       = '0;
    seq_rx_freq_known = 1'b0;
    read_sector(0.0, 2000.0, 2.0, SECTOR_CYCLES + 8);
    seq_rx_freq_known     = 1'b1;
    seq_rx_freq           = writeback_value;
    plant.asperity_on     = 1'b1;
    plant.asperity_start  = 0;
    plant.asperity_length = ASPERITY_BITS;
    plant.asperity_amp    = 1.0;
    plant.asperity_decay  = 0.0;
    for (int p = 0; p < 8; p++) begin
      read_sector(-0.5 + p / 8.0, 2000.0, 2.0, SECTOR_CYCLES + 8);
      rms_data = plant.rms_phase_error(DATA1_FIRST, SECTOR_BITS - 1);
      $display("kick      phase %6.3f T: %0d kicks, RMS bits %0d-%0d %0.2f %% T", -0.5 + p / 8.0,
               kicks, DATA1_FIRST, SECTOR_BITS - 1, 100.0 * rms_data);
      if (kicks > 1) begin
        errors++;
        $error("%0d kicks in one read", kicks);
      end
      if (rms_data < 0.0 || rms_data >= SECTOR_TARGET) begin
        errors++;
        $error("RMS %0.4f T from the first data block on is not below %0.2f", rms_data,
               SECTOR_TARGET);
      end
    end
    plant.asperity_on = 1'b0;
  endtask

  task automatic zone_freq_test();
    logic signed [ZONE_FREQ_W-1:0] stored;
    logic signed [ZONE_FREQ_W-1:0] fallback_start;
    real rms_data;

    // Cold read
    seq_rx_freq = '0;
    seq_rx_freq_known = 1'b0;
    writebacks = 0;
    read_sector(0.25, 2000.0, 2.0, SECTOR_CYCLES + 8);
    expect_writebacks("cold read", 1, 2000.0);
    stored                = writeback_value;

    // An asperity over the whole preamble leaves no estimate: the fallback
    // starts from the zone's frequency, and nothing is written back
    seq_rx_freq_known     = 1'b1;
    seq_rx_freq           = stored;
    plant.asperity_on     = 1'b1;
    plant.asperity_start  = 0;
    plant.asperity_length = ASPERITY_BITS;
    plant.asperity_amp    = 1.0;
    plant.asperity_decay  = 0.0;
    fallback_start        = '0;
    writebacks            = 0;
    fork
      read_sector(0.25, 2000.0, 0.0, SECTOR_CYCLES + 8);
      begin
        @(posedge clk iff dut.loop_track === 1'b1);
        @(negedge clk);
        fallback_start = dut.integrator;
      end
    join
    plant.asperity_on = 1'b0;
    rms_data = plant.rms_phase_error(DATA1_FIRST, SECTOR_BITS - 1);
    $display(
        "zone      asperity read: fallback integrator %0d, register %0d, RMS bits %0d-%0d %0.2f %% T",
        fallback_start, stored, DATA1_FIRST, SECTOR_BITS - 1, 100.0 * rms_data);
    if (fallback_start !== stored) begin
      errors++;
      $error("the fallback started its integrator at %0d, register %0d", fallback_start, stored);
    end
    if (rms_data < 0.0 || rms_data >= SECTOR_TARGET) begin
      errors++;
      $error("RMS %0.4f T from SM2 on after the fallback is not below %0.2f", rms_data,
             SECTOR_TARGET);
    end
    expect_writebacks("asperity over the preamble", 0, 0.0);

    // A replay holds the code and writes nothing back
    seq_rx_cmd.replay = 1'b1;
    writebacks = 0;
    read_sector(0.0, -2000.0, 0.0, SECTOR_CYCLES + 8);
    seq_rx_cmd.replay = 1'b0;
    expect_writebacks("replay", 0, 0.0);

    // At 12 dB the equalized noise is about 30 LSB RMS, so far more than 64
    // samples of a 64-word block miss their ideal sample by 32 or more: the
    // lock monitor trips and nothing is written back
    plant.awgn_on = 1'b1;
    plant.snr_db  = 12.0;
    writebacks    = 0;
    read_sector(0.0, 2000.0, 2.0, SECTOR_CYCLES + 8);
    plant.awgn_on = 1'b0;
    $display("zone      12 dB read: lock monitor %s", dut.monitor_tripped_q ? "tripped" : "held");
    if (dut.monitor_tripped_q !== 1'b1) begin
      errors++;
      $error("the lock monitor did not trip at 12 dB");
    end
    expect_writebacks("12 dB read", 0, 0.0);

    limit_reads();
  endtask

  // The integrator at its limit while the read tracks, and in the read's
  // last tracking cycle. These only show that a read reaches the case under
  // test; the expected write-backs follow from the plant.
  bit limit_seen;
  bit limit_at_end;

  always @(posedge clk) begin
    if (seq_rx_start) begin
      limit_seen   = 1'b0;
      limit_at_end = 1'b0;
    end else if (dut.use_track_gains === 1'b1) begin
      if (dut.integ_at_limit === 1'b1) limit_seen = 1'b1;
      limit_at_end = dut.integ_at_limit === 1'b1;
    end
  end

  // Cold reads at +0.2% and 17.75 dB whose fit takes the integrator past
  // FREQ_LIMIT (2,441 ppm) and whose loop pulls it back. A read that the
  // plant shows in lock ends with the integrator near the offset's, far
  // below the limit, so it must write back. Then a noise-free read at
  // +0.25%, beyond the limit, holds lock with the integrator at the limit and
  // must not write back. The data pattern moves such an integrator a few LSB
  // off the limit in some cycles, so the read must be seen at the limit in
  // its last tracking cycle for the case to count.
  localparam real LIMIT_SNR_DB = 17.75;
  localparam real LIMIT_PHASES[6] = '{-0.375, -0.125, 0.0, 0.125, 0.375, 0.4375};
  localparam real BEYOND_LIMIT_PPM = 2500.0;

  task automatic limit_reads();
    uc3_read_t figures;
    bit lost;
    int exercised;

    exercised = 0;
    seq_rx_freq = '0;
    seq_rx_freq_known = 1'b0;
    plant.awgn_on = 1'b1;
    plant.snr_db = LIMIT_SNR_DB;
    foreach (LIMIT_PHASES[i]) begin
      writebacks = 0;
      read_sector(LIMIT_PHASES[i], 2000.0, 2.0, SECTOR_CYCLES + 8);
      figures = uc3_figures();
      lost = figures.worst_window > LOCK_RMS || figures.worst_mean > SLIP_LIMIT;
      $display(
          "limit     phase %6.3f T: limit %s while tracking, %s at the end, worst 1,024 %5.2f %% T, worst mean of 64 %5.3f T, %0d write-backs",
          LIMIT_PHASES[i], limit_seen ? "reached" : "not reached", limit_at_end ? "at it" : "below",
          100.0 * figures.worst_window, figures.worst_mean, writebacks);
      if (limit_seen && !lost) begin
        exercised++;
        expect_writebacks("in lock after the limit", 1, 2000.0);
      end
    end
    plant.awgn_on = 1'b0;
    if (exercised == 0) begin
      errors++;
      $error("no read in lock took its integrator to the limit");
    end

    writebacks = 0;
    read_sector(0.0, BEYOND_LIMIT_PPM, 0.0, SECTOR_CYCLES + 8);
    figures = uc3_figures();
    lost = figures.worst_window > LOCK_RMS || figures.worst_mean > SLIP_LIMIT;
    $display(
        "limit     %0.0f ppm: integrator %s at the end, worst 1,024 %5.2f %% T, worst mean of 64 %5.3f T",
        BEYOND_LIMIT_PPM, limit_at_end ? "at the limit" : "below the limit",
        100.0 * figures.worst_window, figures.worst_mean);
    if (lost || !limit_at_end) begin
      errors++;
      $error("the read beyond the limit %s, so it does not test the limit at the end",
             lost ? "lost lock" : "ended below the limit");
    end
    expect_writebacks("integrator at the limit at the end", 0, 0.0);
  endtask

  //--------------------------------------------------------------------------
  // Read gates held past the record
  //--------------------------------------------------------------------------

  // Each gate stays high about 4,300 cycles past its record, over unwritten
  // media with white noise, where the loop follows the noise. The write-back
  // must carry the integrator of the record's end, the cycle in which a gate
  // of exactly RECORD_WORDS cycles would be seen low, and lie within 0.08
  // codes a word of the plant's offset, the error from which the
  // timing-recovery specification shows warm reads keeping lock. The next
  // read of the zone starts from it and must keep the lock rule. A gate that
  // falls before its record ends, and a replay, write nothing.
  localparam int LONG_EXTRA = 4300;
  localparam int EARLY_FALL = 100;
  localparam real LONG_SNR_DB = 24.0;
  localparam real LONG_BAND = 0.08 * 4096.0;

  logic signed [ZONE_FREQ_W-1:0] record_end_integ;
  logic signed [ZONE_FREQ_W-1:0] fall_integ;

  // Gate high for gate_cycles edges, the start pulse as in read_sector
  task automatic gate_read(input real phase, input real ppm, input int gate_cycles);
    plant.start_phase = phase;
    plant.freq_ppm    = ppm;
    plant.jitter_pct  = 2.0;
    record_end_integ  = 'x;
    writebacks        = 0;
    @(negedge clk);
    if (seq_rx_cmd.replay) replay_lead();
    read_gate = 1'b1;
    for (int cycle = 1; cycle <= gate_cycles || cycle <= int'(RECORD_WORDS); cycle++) begin
      @(negedge clk);
      seq_rx_start = cycle == 2 && !seq_rx_cmd.replay;
      if (cycle == int'(RECORD_WORDS)) record_end_integ = dut.integrator;
      if (cycle == gate_cycles) begin
        fall_integ = dut.integrator;
        read_gate  = 1'b0;
      end
    end
    repeat (READ_GAP) @(negedge clk);
  endtask

  task automatic long_read(input string when, input real phase, input real ppm, input bit warm);
    uc3_read_t figures;
    real offset;
    seq_rx_freq_known = warm;
    seq_rx_freq       = warm ? writeback_value : '0;
    gate_read(phase, ppm, int'(RECORD_WORDS) + LONG_EXTRA);
    figures = uc3_figures();
    offset  = real'(writeback_value) + ppm * INTEG_PER_PPM;
    $display(
        "long      %s: phase %6.3f T, %6.0f ppm, worst 1,024 %5.2f %% T, worst mean of 64 %5.3f T; integrator %0d at the record's end, %0d at the fall; %0d write-backs, last %0d (%0.3f codes a word off the offset)",
        when, phase, ppm, 100.0 * figures.worst_window, figures.worst_mean, record_end_integ,
        fall_integ, writebacks, writeback_value, offset / 4096.0);
    if (figures.worst_window > LOCK_RMS || figures.worst_mean > SLIP_LIMIT) begin
      errors++;
      $error("%s: the read broke the lock rule", when);
    end
    if (fall_integ == record_end_integ) begin
      errors++;
      $error("%s: the loop did not move past the record, so the case is not exercised", when);
    end
    if (writebacks != 1) begin
      errors++;
      $error("%s: %0d write-backs, expected 1", when, writebacks);
    end else if (writeback_value !== record_end_integ) begin
      errors++;
      $error("%s: wrote %0d, the integrator at the record's end was %0d", when, writeback_value,
             record_end_integ);
    end
    if (offset > LONG_BAND || offset < -LONG_BAND) begin
      errors++;
      $error("%s: written frequency %0.3f codes a word off the plant's offset", when,
             offset / 4096.0);
    end
  endtask

  task automatic gate_long_test();
    plant.awgn_on = 1'b1;
    plant.snr_db  = LONG_SNR_DB;
    long_read("cold at 0 ppm", 0.25, 0.0, 1'b0);
    long_read("warm at 0 ppm", -0.375, 0.0, 1'b1);
    long_read("cold at +0.2%", -0.25, 2000.0, 1'b0);
    long_read("warm at +0.2%", 0.125, 2000.0, 1'b1);

    seq_rx_freq_known = 1'b1;
    seq_rx_freq = writeback_value;
    gate_read(0.0, 2000.0, int'(RECORD_WORDS) - EARLY_FALL);
    expect_writebacks("gate falling before the record's end", 0, 0.0);

    seq_rx_cmd.replay = 1'b1;
    gate_read(0.0, 2000.0, int'(RECORD_WORDS) + LONG_EXTRA);
    seq_rx_cmd.replay = 1'b0;
    expect_writebacks("replay with a long gate", 0, 0.0);
    plant.awgn_on = 1'b0;
  endtask

  initial begin
    trace             = $test$plusargs("trace");
    errors            = 0;
    worst_preamble    = 0.0;
    worst_sector      = 0.0;
    preamble_misses   = 0;
    watch             = 1'b0;
    b2b_on            = 1'b0;
    trace_slot        = 0;
    uc3_points        = 0;
    uc3_reads         = 0;
    uc3_high_reads    = 0;
    uc3_lost_reads    = 0;
    rst_n             = 1'b0;
    read_gate         = 1'b0;
    seq_rx_start      = 1'b0;
    seq_rx_cmd        = '0;
    seq_rx_freq       = '0;
    seq_rx_freq_known = 1'b0;
    acq_detect        = (ADC_W + 3)'(ACQ_DETECT_DEFAULT);
    seq_rx_profile    = profile_default();
    for (int i = 0; i < HISTORY; i++) raw_history[i] = 0;
    for (int k = 0; k < FE_LATENCY; k++) eq_pipe[k] = '0;

    // Preamble, then random data to the sector length
    plant.clear_write();
    for (int k = 0; k < SECTOR_BITS; k++) begin
      if (k < PREAMBLE_BITS) plant.push_bit(k % 4 < 2, 0);
      else plant.push_bit($urandom_range(1), 0);
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    if ($value$plusargs("test=%s", test_name)) begin
      case (test_name)
        "asperity": begin
          asperity_run(0.25, 2000.0);
          asperity_run(-0.25, -2000.0);
        end
        "reset_mid": reset_mid_test(0.125, 2000.0);
        "zone_freq": zone_freq_test();
        "kick": kick_test();
        "detect": detect_test();
        "uc3": uc3_test();
        "back_to_back": back_to_back_test();
        "gate_long": gate_long_test();
        default: begin
          errors++;
          $error("unknown test %s", test_name);
        end
      endcase
      if (errors == 0) $display("PASS");
      else $error("FAIL: %0d checks", errors);
      $finish;
    end

    if ($value$plusargs("phase=%f", one_phase)) begin
      void'($value$plusargs("ppm=%f", one_ppm));
      if ($value$plusargs("jitter=%f", one_jitter)) begin
        if (!$value$plusargs("snr=%f", one_snr)) one_snr = 0.0;
        sector_run(one_phase, one_ppm, one_jitter, one_snr);
      end else preamble_run(one_phase, one_ppm);
      $finish;
    end

    // Acquisition from 32 starting phases over one bit at both frequency
    // limits without jitter, then whole sectors from the same phases with 2 %
    // jitter and with white noise. The jittered acquisition figure over bits
    // 128 to 191 is checked by the uc3 test.
    for (int p = 0; p < SWEEP_PHASES; p++) begin
      preamble_run(-0.5 + p / real'(SWEEP_PHASES), 2000.0);
      preamble_run(-0.5 + p / real'(SWEEP_PHASES), -2000.0);
    end
    $display("worst RMS over bits 128-191 without jitter %0.2f %% T", 100.0 * worst_preamble);
    worst_preamble = 0.0;
    if ($test$plusargs("trace_sectors")) trace = 1'b1;
    for (int p = 0; p < SWEEP_PHASES; p++) begin
      sector_run(-0.5 + p / real'(SWEEP_PHASES), 2000.0, 2.0, 0.0, 1'b0);
      sector_run(-0.5 + p / real'(SWEEP_PHASES), -2000.0, 2.0, 0.0, 1'b0);
    end
    foreach (SECTOR_SNR_DB[i]) sector_run(0.25, 2000.0, 2.0, SECTOR_SNR_DB[i], 1'b0);
    $display(
        "with 2 %% jitter: worst RMS over bits 128-191 %0.2f %% T (%0d of %0d reads at 3 %% T or more), over the sector %0.2f %% T",
        100.0 * worst_preamble, preamble_misses, 2 * SWEEP_PHASES + 2, 100.0 * worst_sector);

    if (errors == 0) $display("PASS");
    else $error("FAIL: %0d checks", errors);
    $finish;
  end

  // Word strengths for the start-word check. These processes stay below the
  // stimulus block, so that its random data bits do not change with them.
  always @(posedge clk) begin
    if (read_gate && !gate_seen) word_index = 0;
    else word_index++;
    gate_seen = read_gate;
  end

  always @(negedge clk) begin
    int in_phase;
    int quadrature;
    int sum;
    if (gate_seen && word_index >= 0 && word_index < START_LIMIT) begin
      in_phase = 0;
      quadrature = 0;
      sum = 0;
      for (int i = 0; i < LANES; i++) begin
        int value;
        value = int'(signed'(adc_sample[i]));
        sum += value;
        if (i % 2 == 0) in_phase += (i % 4 == 0) ? value : -value;
        else quadrature += (i % 4 == 3) ? value : -value;
      end
      word_strength[word_index] = (in_phase < 0 ? -in_phase : in_phase) +
          (quadrature < 0 ? -quadrature : quadrature);
      word_is_hot[word_index] = seq_rx_profile.ta_threshold != 0 &&
          (sum < 0 ? -sum : sum) > 2 * int'(seq_rx_profile.ta_threshold);
    end
  end

  // Words on the adaptation port against their own record's target
  always @(posedge clk) begin
    for (int k = LINE_DEPTH - 1; k > 0; k--) begin
      line_sample[k] = line_sample[k-1];
      line_valid[k]  = line_valid[k-1];
      line_first[k]  = line_first[k-1];
      line_target[k] = line_target[k-1];
    end
    if (seq_rx_start) started_target = seq_rx_profile.target;
    if (fe_eq_valid && fe_eq_first) record_target = started_target;
    line_sample[0] = fe_eq_sample;
    line_valid[0]  = fe_eq_valid === 1'b1;
    line_first[0]  = fe_eq_valid === 1'b1 && fe_eq_first === 1'b1;
    line_target[0] = record_target;

    // Word PORT_DELAY cycles back is the one on the adaptation port
    if (b2b_on && tr_adapt_valid === 1'b1) begin
      int window[WINDOW_SAMPLES];
      logic [LANES-1:0] expected;
      target_t target;
      if (!line_valid[PORT_DELAY]) begin
        errors++;
        $error("an adaptation word with no equalized word %0d cycles before", PORT_DELAY);
      end
      target = line_target[PORT_DELAY];
      if (line_first[PORT_DELAY]) begin
        record_words = 0;
        first_seen++;
      end
      for (int w = 0; w < 3; w++) begin
        for (int i = 0; i < LANES; i++) begin
          window[LANES*w+i] = line_valid[PORT_DELAY+1-w] ?
              int'(signed'(line_sample[PORT_DELAY+1-w][i])) : 0;
        end
      end
      expected = window_decisions(window, target);
      if (tr_adapt_decision !== expected) begin
        if (decision_errors < 8) begin
          $display("b2b       word %0d of its record: decisions %02h, expected %02h", record_words,
                   tr_adapt_decision, expected);
        end
        decision_errors++;
      end
      if (record_words < FIRST_WORDS && target == TARGET && window_decisions(
              window, MIS_SET_TARGET
          ) != expected)
        discriminating++;
      for (int i = 0; i < LANES; i++) begin
        int reference;
        reference = slicer_reference(int'(signed'(line_sample[PORT_DELAY][i])), tr_adapt_decision,
                                     port_before, i, target);
        if (int'(signed'(tr_adapt_error[i])) != reference) begin
          if (error_errors < 8) begin
            $display("b2b       word %0d of its record, lane %0d: error %0d, expected %0d",
                     record_words, i, signed'(tr_adapt_error[i]), reference);
          end
          error_errors++;
        end
      end
      record_words++;
      port_words++;
    end
    port_before = tr_adapt_decision;
  end

endmodule
