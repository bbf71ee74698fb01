// Head, media and ADC model that plays back one recorded sector
module kr_plant
  import kr_pkg::*;
#(
    parameter int unsigned GATE_OFFSET_BITS = 16,
    parameter int unsigned WINDOW_BITS = 16,
    parameter int unsigned MAX_BITS = 65536,
    parameter int unsigned RECORD_SAMPLES = 131072,
    parameter int unsigned PI_LATENCY = 6,
    parameter int unsigned PI_STEP_LIMIT = 16
) (
    input logic clk_ch,
    input logic read_gate,
    input logic [PI_W-1:0] pi_code,
    // verilator lint_off PROCASSINIT
    // a model without reset starts from its declared state
    output logic [LANES-1:0][ADC_W-1:0] adc_sample = '0
    // verilator lint_on PROCASSINIT
);

  localparam real PI = 3.141592653589793;
  localparam real ADC_SCALE = real'(1 << (ADC_W - 1));
  localparam int ADC_MIN = -(1 << (ADC_W - 1));
  localparam int ADC_MAX = (1 << (ADC_W - 1)) - 1;
  localparam real TWO_POW_MINUS_53 = 1.0 / 9007199254740992.0;
  localparam longint unsigned GOLDEN = 64'h9E37_79B9_7F4A_7C15;

  localparam int STREAM_JITTER = 1;
  localparam int STREAM_AMPLITUDE = 2;
  localparam int STREAM_WIDTH = 3;
  localparam int STREAM_NOISE = 4;
  localparam int STREAM_BASELINE = 5;
  localparam int STREAM_IDLE = 6;

  localparam int BASELINE_OFF = 0;
  localparam int BASELINE_SINE = 1;
  localparam int BASELINE_WALK = 2;

  // Knobs, lengths and positions in bit periods T. Every knob is taken at the
  // gate, so a change during playback waits for the next gate.
  real amplitude = 1.0;
  real pw50 = 2.5;
  real full_scale = 1.25;
  real precomp_step = 0.02;
  real jitter_pct = 0.0;
  real amp_noise_pct = 0.0;
  real width_noise_pct = 0.0;
  bit awgn_on = 1'b0;
  real snr_db = 30.0;
  int baseline_mode = BASELINE_OFF;
  real baseline_amp = 0.0;
  real baseline_period = 2000.0;
  bit asperity_on = 1'b0;
  int asperity_start = 0;
  int asperity_length = 0;
  real asperity_amp = 0.0;
  real asperity_decay = 0.0;
  real freq_ppm = 0.0;
  real start_phase = 0.0;
  int gate_offset = GATE_OFFSET_BITS;
  longint unsigned seed = 1;

  // Recorded write
  byte unsigned write_bit[MAX_BITS];
  byte unsigned write_code[MAX_BITS];
  int write_count = 0;

  // Transitions of the current playback, bit write_count is the return to zero
  real transition_time[MAX_BITS+1];
  real transition_amp[MAX_BITS+1];
  real transition_width[MAX_BITS+1];

  // Playback state
  // verilator lint_off PROCASSINIT
  // a model without reset starts from its declared state
  bit gate_last = 1'b0;
  bit plusargs_taken = 1'b0;
  // verilator lint_on PROCASSINIT
  bit playing = 1'b0;
  int playback_count = 0;
  longint sample_index = 0;
  longint idle_index = 0;
  longint steps_anchor;
  real origin;
  real rate;
  real scale;
  real noise_sigma;
  real walk_level;
  real walk_pole;
  real walk_gain;
  real taken_baseline_amp;
  real taken_baseline_period;
  int taken_baseline_mode;
  bit taken_awgn_on;
  bit taken_asperity_on;
  real taken_asperity_start;
  real taken_asperity_end;
  real taken_asperity_amp;
  real taken_asperity_decay;
  longint unsigned noise_key;
  longint unsigned walk_key;
  longint unsigned idle_key;

  // Record of the playback since the last gate
  real record_position[RECORD_SAMPLES];
  byte record_value[RECORD_SAMPLES];

  longint pi_steps;

  kr_pi_model #(
      .LATENCY   (PI_LATENCY),
      .STEP_LIMIT(PI_STEP_LIMIT)
  ) pi_model (
      .clk_ch  (clk_ch),
      .pi_code (pi_code),
      .pi_steps(pi_steps)
  );

  //--------------------------------------------------------------------------
  // Random numbers
  //--------------------------------------------------------------------------

  // Counter-based draws, so draw (stream, index) of a playback is the same in
  // the Python plant and does not depend on the order of the calls
  function automatic longint unsigned mix64(input longint unsigned value);
    longint unsigned z;
    z = value;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  function automatic longint unsigned stream_key(input int playback, input int stream);
    return mix64(seed + GOLDEN * (longint'(playback) * 16 + longint'(stream) + 1));
  endfunction

  function automatic real uniform(input longint unsigned key, input longint index, input int slot);
    longint unsigned z;
    z = mix64(key + GOLDEN * (2 * index + longint'(slot) + 1));
    return (real'(z >> 11) + 0.5) * TWO_POW_MINUS_53;
  endfunction

  function automatic real normal(input longint unsigned key, input longint index);
    real first;
    real second;
    first  = uniform(key, index, 0);
    second = uniform(key, index, 1);
    return $sqrt(-2.0 * $ln(first)) * $cos(2.0 * PI * second);
  endfunction

  //--------------------------------------------------------------------------
  // Recorded write
  //--------------------------------------------------------------------------

  task automatic clear_write();
    write_count = 0;
  endtask

  task automatic push_bit(input bit value, input int code);
    if (write_count >= int'(MAX_BITS)) $fatal(1, "kr_plant: more than %0d bits written", MAX_BITS);
    write_bit[write_count]  = byte'(value);
    write_code[write_count] = byte'(code & 7);
    write_count++;
  endtask

  task automatic push_cycle(input logic [LANES-1:0] nrz,
                            input logic [LANES-1:0][PRECOMP_W-1:0] precomp);
    for (int lane = 0; lane < int'(LANES); lane++) push_bit(nrz[lane], int'(precomp[lane]));
  endtask

  // Lines 'NN PPPPPP' as the write capture gives them, '#' lines skipped
  task automatic load_capture(input string path, input int skip_cycles);
    int fd;
    int line_number;
    string line;
    logic [LANES-1:0] nrz;
    logic [LANES-1:0][PRECOMP_W-1:0] precomp;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "kr_plant: cannot open %s", path);
    clear_write();
    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if ($sscanf(line, "%h %h", nrz, precomp) != 2) $fatal(1, "kr_plant: bad line in %s", path);
      if (line_number >= skip_cycles) push_cycle(nrz, precomp);
      line_number++;
    end
    $fclose(fd);
  endtask

  //--------------------------------------------------------------------------
  // Playback
  //--------------------------------------------------------------------------

  task automatic take_transitions(input int playback);
    longint unsigned jitter_key;
    longint unsigned amp_key;
    longint unsigned width_key;
    jitter_key = stream_key(playback, STREAM_JITTER);
    amp_key = stream_key(playback, STREAM_AMPLITUDE);
    width_key = stream_key(playback, STREAM_WIDTH);
    for (int k = 0; k <= write_count; k++) begin
      int  value;
      int  previous;
      real sign;
      real code;
      real jitter;
      real amp_noise;
      real width_noise;
      value = k < write_count ? int'(write_bit[k]) : 0;
      previous = k > 0 ? int'(write_bit[k-1]) : 0;
      sign = real'(value - previous);
      code = k < write_count ? real'(write_code[k]) : 0.0;
      jitter = 0.0;
      amp_noise = 0.0;
      width_noise = 0.0;
      if (sign != 0.0) begin
        if (jitter_pct != 0.0) jitter = normal(jitter_key, longint'(k));
        if (amp_noise_pct != 0.0) amp_noise = normal(amp_key, longint'(k));
        if (width_noise_pct != 0.0) width_noise = normal(width_key, longint'(k));
      end
      transition_time[k]  = (real'(k) - precomp_step * code) + jitter_pct * 0.01 * jitter;
      transition_amp[k]   = sign * (amplitude * (1.0 + amp_noise_pct * 0.01 * amp_noise));
      transition_width[k] = pw50 * (1.0 + width_noise_pct * 0.01 * width_noise);
    end
  endtask

  task automatic start_playback(input longint steps_now);
    take_transitions(playback_count);
    noise_key = stream_key(playback_count, STREAM_NOISE);
    walk_key = stream_key(playback_count, STREAM_BASELINE);
    origin = 0.5 + start_phase - real'(gate_offset);
    rate = 1.0 + freq_ppm * 1e-6;
    scale = ADC_SCALE / full_scale;
    noise_sigma = amplitude * 10.0 ** (-snr_db / 20.0);
    walk_pole = 1.0 - 1.0 / baseline_period;
    walk_gain = baseline_amp * $sqrt(1.0 - walk_pole * walk_pole);
    walk_level = 0.0;
    taken_baseline_mode = baseline_mode;
    taken_baseline_amp = baseline_amp;
    taken_baseline_period = baseline_period;
    taken_awgn_on = awgn_on;
    taken_asperity_on = asperity_on;
    taken_asperity_start = real'(asperity_start);
    taken_asperity_end = real'(asperity_start) + real'(asperity_length);
    taken_asperity_amp = asperity_amp;
    taken_asperity_decay = asperity_decay;
    steps_anchor = steps_now;
    sample_index = 0;
    playing = 1'b1;
    playback_count++;
  endtask

  function automatic real media_signal(input real position);
    int  centre;
    int  first;
    int  last;
    real sum;
    centre = int'($floor(position));
    first  = centre - int'(WINDOW_BITS);
    last   = centre + int'(WINDOW_BITS);
    if (first < 0) first = 0;
    if (last > write_count) last = write_count;
    sum = 0.0;
    for (int k = first; k <= last; k++) begin
      if (transition_amp[k] != 0.0) begin
        real distance;
        distance = 2.0 * (position - transition_time[k]) / transition_width[k];
        sum = sum + transition_amp[k] / (1.0 + distance * distance);
      end
    end
    return sum;
  endfunction

  function automatic logic signed [ADC_W-1:0] quantize(input real signal);
    real code;
    code = $floor(signal * scale + 0.5);
    if (code < real'(ADC_MIN)) code = real'(ADC_MIN);
    if (code > real'(ADC_MAX)) code = real'(ADC_MAX);
    return ADC_W'(int'(code));
  endfunction

  task automatic next_sample(input longint steps_now, output logic signed [ADC_W-1:0] value);
    real position;
    real signal;
    if (!playing) begin
      signal = 0.0;
      if (awgn_on) signal = amplitude * 10.0 ** (-snr_db / 20.0) * normal(idle_key, idle_index);
      idle_index++;
      value = quantize(signal);
      return;
    end

    position = origin + rate * (real'(sample_index) + real'(steps_now - steps_anchor) / 128.0);
    signal   = media_signal(position);

    // Baseline
    if (taken_baseline_mode == BASELINE_SINE) begin
      signal = signal +
          taken_baseline_amp * $sin(2.0 * PI * real'(sample_index) / taken_baseline_period);
    end else if (taken_baseline_mode == BASELINE_WALK) begin
      if (sample_index == 0) walk_level = taken_baseline_amp * normal(walk_key, 0);
      else walk_level = walk_pole * walk_level + walk_gain * normal(walk_key, sample_index);
      signal = signal + walk_level;
    end

    // Thermal asperity
    if (taken_asperity_on && position >= taken_asperity_start && position < taken_asperity_end)
    begin
      if (taken_asperity_decay > 0.0)
        signal = signal + taken_asperity_amp * $exp(
            -(position - taken_asperity_start) / taken_asperity_decay
        );
      else signal = signal + taken_asperity_amp;
    end

    if (taken_awgn_on) signal = signal + noise_sigma * normal(noise_key, sample_index);

    value = quantize(signal);
    if (sample_index < longint'(RECORD_SAMPLES)) begin
      record_position[int'(sample_index)] = position;
      record_value[int'(sample_index)] = byte'(value);
    end
    sample_index++;
  endtask

  // verilator lint_off BLKSEQ
  // model state is updated in place, only the port is a flop
  // Plusargs are taken at the first edge, so they override whatever the
  // testbench set at time zero
  always @(posedge clk_ch) begin
    logic [LANES-1:0][ADC_W-1:0] word;
    if (!plusargs_taken) begin
      apply_plusargs();
      idle_key = stream_key(0, STREAM_IDLE);
      plusargs_taken = 1'b1;
    end
    if (read_gate === 1'b1 && !gate_last) start_playback(pi_steps);
    gate_last = read_gate === 1'b1;
    for (int lane = 0; lane < int'(LANES); lane++) begin
      next_sample(pi_steps, word[lane]);
    end
    adc_sample <= word;
  end
  // verilator lint_on BLKSEQ

  //--------------------------------------------------------------------------
  // Record access
  //--------------------------------------------------------------------------

  function automatic int recorded_samples();
    if (!playing) return 0;
    return sample_index < longint'(RECORD_SAMPLES) ? int'(sample_index) : int'(RECORD_SAMPLES);
  endfunction

  function automatic int playbacks();
    return playback_count;
  endfunction

  function automatic int written_bits();
    return write_count;
  endfunction

  // Media position of a sample in T, bit k spans [k, k + 1)
  function automatic real sample_position(input int sample);
    if (sample < 0 || sample >= recorded_samples())
      $fatal(1, "kr_plant: sample %0d is not recorded", sample);
    return record_position[sample];
  endfunction

  function automatic int sample_value(input int sample);
    if (sample < 0 || sample >= recorded_samples())
      $fatal(1, "kr_plant: sample %0d is not recorded", sample);
    return int'(record_value[sample]);
  endfunction

  // Sampling instant minus the nearest bit centre, in T, from -0.5 to 0.5
  function automatic real phase_error(input int sample);
    real position;
    position = sample_position(sample);
    return position - $floor(position) - 0.5;
  endfunction

  // RMS phase error over the samples that fall in media bits first to last;
  // -1 when none does
  function automatic real rms_phase_error(input int first_bit, input int last_bit);
    real sum;
    int  count;
    sum   = 0.0;
    count = 0;
    for (int sample = 0; sample < recorded_samples(); sample ++) begin
      real bit_index;
      bit_index = $floor(record_position[sample]);
      if (bit_index >= real'(first_bit) && bit_index <= real'(last_bit)) begin
        real error;
        error = phase_error(sample);
        sum   = sum + error * error;
        count++;
      end
    end
    return count == 0 ? -1.0 : $sqrt(sum / real'(count));
  endfunction

  function automatic real rms_phase_error_samples(input int first, input int last);
    real sum;
    int  count;
    sum   = 0.0;
    count = 0;
    for (int sample = first; sample <= last; sample ++) begin
      real error;
      error = phase_error(sample);
      sum   = sum + error * error;
      count++;
    end
    return count == 0 ? -1.0 : $sqrt(sum / real'(count));
  endfunction

  // One line per cycle, the word packed as on adc_sample
  task automatic write_samples(input string path);
    int fd;
    logic [LANES-1:0][ADC_W-1:0] word;
    fd = $fopen(path, "w");
    if (fd == 0) $fatal(1, "kr_plant: cannot open %s", path);
    for (int cycle = 0; cycle < recorded_samples() / int'(LANES); cycle++) begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        word[lane] = ADC_W'(record_value[cycle*int'(LANES)+lane]);
      end
      $fwrite(fd, "%014h\n", word);
    end
    $fclose(fd);
  endtask

  //--------------------------------------------------------------------------
  // Start-up
  //--------------------------------------------------------------------------

  task automatic apply_plusargs();
    string path;
    int skip;
    int value;
    void'($value$plusargs("plant_amplitude=%f", amplitude));
    void'($value$plusargs("plant_pw50=%f", pw50));
    void'($value$plusargs("plant_full_scale=%f", full_scale));
    void'($value$plusargs("plant_precomp_step=%f", precomp_step));
    void'($value$plusargs("plant_jitter_pct=%f", jitter_pct));
    void'($value$plusargs("plant_amp_noise_pct=%f", amp_noise_pct));
    void'($value$plusargs("plant_width_noise_pct=%f", width_noise_pct));
    if ($value$plusargs("plant_snr_db=%f", snr_db)) awgn_on = 1'b1;
    void'($value$plusargs("plant_baseline_mode=%d", baseline_mode));
    void'($value$plusargs("plant_baseline_amp=%f", baseline_amp));
    void'($value$plusargs("plant_baseline_period=%f", baseline_period));
    if ($value$plusargs("plant_asperity_start=%d", asperity_start)) asperity_on = 1'b1;
    void'($value$plusargs("plant_asperity_length=%d", asperity_length));
    void'($value$plusargs("plant_asperity_amp=%f", asperity_amp));
    void'($value$plusargs("plant_asperity_decay=%f", asperity_decay));
    void'($value$plusargs("plant_freq_ppm=%f", freq_ppm));
    void'($value$plusargs("plant_start_phase=%f", start_phase));
    void'($value$plusargs("plant_gate_offset=%d", gate_offset));
    if ($value$plusargs("plant_seed=%d", value)) seed = longint'(value);
    if ($value$plusargs("plant_capture=%s", path)) begin
      skip = 0;
      void'($value$plusargs("plant_capture_skip=%d", skip));
      load_capture(path, skip);
    end
  endtask

endmodule
