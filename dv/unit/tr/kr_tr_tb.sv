// Timing recovery bring-up: acquisition sweep and a jittered sector on the plant
module kr_tr_tb #(
    parameter int FREQ_LIMIT  = 10240,
    parameter int DOUBT_LIMIT = 24
);
  timeunit 1ps; timeprecision 1ps;

  import kr_pkg::*;

  localparam int CH_PERIOD = 2083;
  localparam int FE_LATENCY = 12;
  localparam int EQ_TAPS = 12;
  localparam int EQ_LEAD = 3;
  localparam int HISTORY = 32;
  localparam int PREAMBLE_CYCLES = 40;
  localparam real PREAMBLE_TARGET = 0.03;
  localparam real SECTOR_TARGET = 0.05;
  localparam real SECTOR_SNR_DB[2] = '{36.0, 30.0};

  // Least-squares equalizer from the PW50 2.5 Lorentzian to the target below, 1/256
  localparam int EQ_TAP[EQ_TAPS] = '{-5, -6, 0, -158, 99, 533, 99, -159, 2, -8, -2, -3};
  localparam logic [TARGET_TAPS-1:0][TARGET_W-1:0] TARGET = {8'd240, 8'd224, 8'd0, 8'd32, 8'd16};

  logic clk;
  logic rst_n;
  logic read_gate;
  logic seq_rx_start;
  rx_cmd_t seq_rx_cmd;
  profile_t seq_rx_profile;
  logic fe_eq_valid;
  logic [LANES-1:0][EQ_W-1:0] fe_eq_sample;
  logic fe_ta_flag;
  logic [PI_W-1:0] pi_code;
  logic [LANES-1:0][ADC_W-1:0] adc_sample;
  logic tr_adapt_valid;
  logic [LANES-1:0] tr_adapt_decision;
  logic [LANES-1:0][EQ_W-1:0] tr_adapt_error;

  kr_plant plant (
      .clk_ch    (clk),
      .read_gate (read_gate),
      .pi_code   (pi_code),
      .adc_sample(adc_sample)
  );

  kr_tr #(
      .FE_LATENCY (FE_LATENCY),
      .FREQ_LIMIT (FREQ_LIMIT),
      .DOUBT_LIMIT(DOUBT_LIMIT)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .adc_sample       (adc_sample),
      .read_gate        (read_gate),
      .seq_rx_start     (seq_rx_start),
      .seq_rx_cmd       (seq_rx_cmd),
      .seq_rx_profile   (seq_rx_profile),
      .fe_eq_valid      (fe_eq_valid),
      .fe_eq_sample     (fe_eq_sample),
      .fe_ta_flag       (fe_ta_flag),
      .pi_code          (pi_code),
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
  assign fe_eq_valid  = 1'b1;
  assign fe_ta_flag   = 1'b0;

  //--------------------------------------------------------------------------
  // Runs
  //--------------------------------------------------------------------------

  int  errors;
  real worst_preamble;
  bit  trace;
  real one_phase;
  real one_ppm;
  real one_jitter;
  real one_snr;

  // Per-cycle trace for bring-up, with +trace
  always @(posedge clk) begin
    if (trace && read_gate) begin
      $display(
          "  t %0t state %0d code %3d phase %0d integ %0d angle %0d err %0d pd %0d v %0d eff %0d",
          $time, dut.u_acq.state_q, pi_code, dut.u_loop.phase_q >> 12, dut.u_loop.integ_q,
          dut.angle, dut.u_loop.stage_d.error >>> 12, dut.pd_error, dut.pd_valid,
          dut.u_loop.code_effective);
    end
  end

  function automatic profile_t profile_default();
    profile_t profile;
    profile               = '0;
    profile.target        = TARGET;
    profile.acq_kp_shift  = 4'h4;
    profile.acq_ki_shift  = 4'hA;
    // The angle loop must cover the whole preamble, 16 gate-offset bits and 192 preamble bits
    profile.acq_bits      = 12'd208;
    profile.trk_kp_shift  = 4'h6;
    profile.trk_ki_shift  = 4'hC;
    profile.fallback_bits = 12'd1024;
    // Bring-up overrides
    void'($value$plusargs("acq_kp=%d", profile.acq_kp_shift));
    void'($value$plusargs("acq_ki=%d", profile.acq_ki_shift));
    void'($value$plusargs("acq_bits=%d", profile.acq_bits));
    return profile;
  endfunction

  // Gate, then the start pulse in the cycle the sequencer would give it
  task automatic read_sector(input real phase, input real ppm, input real jitter, input int cycles);
    plant.start_phase = phase;
    plant.freq_ppm    = ppm;
    plant.jitter_pct  = jitter;
    @(negedge clk);
    read_gate = 1'b1;
    @(negedge clk);
    @(negedge clk);
    seq_rx_start = 1'b1;
    @(negedge clk);
    seq_rx_start = 1'b0;
    repeat (cycles) @(negedge clk);
    read_gate = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  task automatic preamble_run(input real phase, input real ppm);
    real rms;
    read_sector(phase, ppm, 0.0, PREAMBLE_CYCLES);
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

  task automatic sector_run(input real phase, input real ppm, input real jitter, input real snr_db);
    real rms;
    plant.awgn_on = snr_db > 0.0;
    plant.snr_db  = snr_db;
    read_sector(phase, ppm, jitter, SECTOR_CYCLES + 8);
    plant.awgn_on = 1'b0;
    rms = plant.rms_phase_error(PREAMBLE_BITS, SECTOR_BITS - 1);
    if (trace) begin
      for (int w = 0; w < SECTOR_CYCLES; w += 64) begin
        $display("  word %4d  phase error %7.3f T", w, plant.phase_error(LANES * w));
      end
    end
    $display(
        "sector    phase %6.3f T  offset %6.0f ppm  jitter %3.1f %%  SNR %4.1f dB  RMS over bits %0d-%0d  %6.2f %% T",
        phase, ppm, jitter, snr_db, PREAMBLE_BITS, SECTOR_BITS - 1, 100.0 * rms);
    if (rms < 0.0 || rms >= SECTOR_TARGET) begin
      errors++;
      $error("sector RMS %0.4f T is not below %0.2f", rms, SECTOR_TARGET);
    end
  endtask

  initial begin
    trace          = $test$plusargs("trace");
    errors         = 0;
    worst_preamble = 0.0;
    rst_n          = 1'b0;
    read_gate      = 1'b0;
    seq_rx_start   = 1'b0;
    seq_rx_cmd     = '0;
    seq_rx_profile = profile_default();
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

    if ($value$plusargs("phase=%f", one_phase)) begin
      void'($value$plusargs("ppm=%f", one_ppm));
      if ($value$plusargs("jitter=%f", one_jitter)) begin
        if (!$value$plusargs("snr=%f", one_snr)) one_snr = 0.0;
        sector_run(one_phase, one_ppm, one_jitter, one_snr);
      end else preamble_run(one_phase, one_ppm);
      $finish;
    end

    // Starting phases over one bit at both frequency limits
    for (int p = 0; p < 16; p++) begin
      preamble_run(-0.5 + p / 16.0, 2000.0);
      preamble_run(-0.5 + p / 16.0, -2000.0);
    end
    $display("worst preamble RMS %0.2f %% T", 100.0 * worst_preamble);

    // Whole sectors with 2 % jitter
    if ($test$plusargs("trace_sectors")) trace = 1'b1;
    sector_run(0.5, 2000.0, 2.0, 0.0);
    sector_run(-0.25, -2000.0, 2.0, 0.0);

    // The same with white noise
    foreach (SECTOR_SNR_DB[i]) sector_run(0.25, 2000.0, 2.0, SECTOR_SNR_DB[i]);

    if (errors == 0) $display("PASS");
    else $error("FAIL: %0d checks", errors);
    $finish;
  end

endmodule
