// Plant unit testbench against the Python plant's expected words
module kr_plant_tb;
  timeunit 1ps; timeprecision 1ps;

  import kr_pkg::*;

  localparam int CH_PERIOD = 2083;
  localparam int MAX_CYCLES = 8192;
  localparam int PI_LATENCY = 6;
  localparam real POSITION_TOLERANCE = 1e-9;

  logic clk_ch;
  logic read_gate;
  logic [PI_W-1:0] pi_code;
  logic [LANES-1:0][ADC_W-1:0] adc_sample;

  kr_plant plant (
      .clk_ch    (clk_ch),
      .read_gate (read_gate),
      .pi_code   (pi_code),
      .adc_sample(adc_sample)
  );

  int errors;
  string case_name;
  string case_path;
  string capture_path;
  string pi_path;
  string expected_path;
  string dump_path;
  int capture_skip;
  int cycles;

  int pi_codes[MAX_CYCLES+PI_LATENCY];
  logic [LANES-1:0][ADC_W-1:0] words[MAX_CYCLES];
  logic [LANES-1:0][ADC_W-1:0] expected[MAX_CYCLES];

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endfunction

  function automatic bit near(input real value, input real target, input real tolerance);
    return value - target <= tolerance && target - value <= tolerance;
  endfunction

  initial begin
    clk_ch = 1'b0;
    forever #(CH_PERIOD / 2) clk_ch = ~clk_ch;
  end

  //--------------------------------------------------------------------------
  // Case files
  //--------------------------------------------------------------------------

  function automatic real to_real(input string text);
    real value;
    if ($sscanf(text, "%f", value) != 1) $fatal(1, "not a number: %s", text);
    return value;
  endfunction

  function automatic int to_int(input string text);
    int value;
    if ($sscanf(text, "%d", value) != 1) $fatal(1, "not an integer: %s", text);
    return value;
  endfunction

  task automatic read_config(input string path);
    int fd;
    string line;
    string key;
    string value;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%s %s", key, value) != 2) $fatal(1, "bad line in %s: %s", path, line);
      case (key)
        "capture": capture_path = value;
        "capture_skip": capture_skip = to_int(value);
        "cycles": cycles = to_int(value);
        "pi_file": pi_path = value;
        "expected": expected_path = value;
        "amplitude": plant.amplitude = to_real(value);
        "pw50": plant.pw50 = to_real(value);
        "full_scale": plant.full_scale = to_real(value);
        "precomp_step": plant.precomp_step = to_real(value);
        "jitter_pct": plant.jitter_pct = to_real(value);
        "amp_noise_pct": plant.amp_noise_pct = to_real(value);
        "width_noise_pct": plant.width_noise_pct = to_real(value);
        "awgn_on": plant.awgn_on = to_int(value) != 0;
        "snr_db": plant.snr_db = to_real(value);
        "baseline_mode": plant.baseline_mode = to_int(value);
        "baseline_amp": plant.baseline_amp = to_real(value);
        "baseline_period": plant.baseline_period = to_real(value);
        "asperity_on": plant.asperity_on = to_int(value) != 0;
        "asperity_start": plant.asperity_start = to_int(value);
        "asperity_length": plant.asperity_length = to_int(value);
        "asperity_amp": plant.asperity_amp = to_real(value);
        "asperity_decay": plant.asperity_decay = to_real(value);
        "freq_ppm": plant.freq_ppm = to_real(value);
        "start_phase": plant.start_phase = to_real(value);
        "gate_offset": plant.gate_offset = to_int(value);
        "window":
        if (to_int(value) != int'(plant.WINDOW_BITS))
          $fatal(1, "case window %s differs from WINDOW_BITS", value);
        "seed": plant.seed = longint'(to_int(value));
        default: $fatal(1, "unknown key %s in %s", key, path);
      endcase
    end
    $fclose(fd);
    if (cycles <= 0 || cycles > MAX_CYCLES) $fatal(1, "case length %0d out of range", cycles);
  endtask

  task automatic read_hex_lines(input string path, input int count, input bit is_word);
    int fd;
    int lines;
    string line;
    logic [LANES-1:0][ADC_W-1:0] word;
    int code;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    lines = 0;
    while ($fgets(
        line, fd
    ) > 0 && lines < count) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if (is_word) begin
        if ($sscanf(line, "%h", word) != 1) $fatal(1, "bad line in %s", path);
        expected[lines] = word;
      end else begin
        if ($sscanf(line, "%h", code) != 1) $fatal(1, "bad line in %s", path);
        pi_codes[lines] = code;
      end
      lines++;
    end
    $fclose(fd);
    if (lines != count) $fatal(1, "%s has %0d lines, %0d wanted", path, lines, count);
  endtask

  // The same record pushed a cycle at a time instead of loaded by the plant
  task automatic push_capture(input string path, input int skip_cycles);
    int fd;
    int line_number;
    string line;
    logic [LANES-1:0] nrz;
    logic [LANES-1:0][PRECOMP_W-1:0] precomp;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    plant.clear_write();
    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h", nrz, precomp) != 2) $fatal(1, "bad line in %s", path);
      if (line_number >= skip_cycles) plant.push_cycle(nrz, precomp);
      line_number++;
    end
    $fclose(fd);
  endtask

  //--------------------------------------------------------------------------
  // Playback
  //--------------------------------------------------------------------------

  // Code m is sampled at edge g - 6 + m, where edge g samples the gate high
  // and drives word 0. Inputs change and words are read on the falling edge.
  task automatic play();
    pi_code   = PI_W'(pi_codes[0]);
    read_gate = 1'b0;
    repeat (12) @(negedge clk_ch);
    for (int m = 0; m < cycles + PI_LATENCY + 1; m++) begin
      @(negedge clk_ch);
      if (m > PI_LATENCY) words[m-PI_LATENCY-1] = adc_sample;
      if (m < cycles + PI_LATENCY) begin
        pi_code   = PI_W'(pi_codes[m]);
        read_gate = m >= PI_LATENCY;
      end
    end
    read_gate = 1'b0;
    if (plant.recorded_samples() < cycles * int'(LANES))
      fail($sformatf("only %0d samples recorded", plant.recorded_samples()));
  endtask

  task automatic compare_expected();
    int exact;
    int off_by_one;
    int worst;
    exact = 0;
    off_by_one = 0;
    worst = 0;
    for (int n = 0; n < cycles; n++) begin
      for (int lane = 0; lane < int'(LANES); lane++) begin
        int got;
        int want;
        int difference;
        got = int'(signed'(words[n][lane]));
        want = int'(signed'(expected[n][lane]));
        difference = got > want ? got - want : want - got;
        if (difference > worst) worst = difference;
        if (difference == 0) exact++;
        else if (difference == 1) off_by_one++;
        else fail($sformatf("word %0d lane %0d: sample %0d, Python plant %0d", n, lane, got, want));
      end
    end
    $display("%s: %0d samples, %0d equal to the Python plant, %0d off by one LSB, worst %0d",
             case_name, cycles * LANES, exact, off_by_one, worst);
    // Rounding of the two plants may split only on a value within an ulp of a step
    if (off_by_one * 1000 > cycles * int'(LANES))
      fail($sformatf("%0d samples off by one LSB, more than 0.1%%", off_by_one));
  endtask

  //--------------------------------------------------------------------------
  // Checks per case
  //--------------------------------------------------------------------------

  function automatic real wrapped(input real value);
    return value - $floor(value + 0.5);
  endfunction

  task automatic check_static_error(input real want);
    real worst;
    worst = 0.0;
    for (int sample = 0; sample < cycles * int'(LANES); sample ++) begin
      real error;
      error = plant.phase_error(sample) - want;
      if (error < 0.0) error = -error;
      if (error > worst) worst = error;
    end
    $display("%s: recorded phase error %f T on every sample, largest departure %e", case_name,
             want, worst);
    if (worst > POSITION_TOLERANCE)
      fail($sformatf("phase error departs from %f by %e", want, worst));
  endtask

  task automatic check_drift(input real ppm, input real first_error);
    real per_sample;
    real worst;
    per_sample = ppm * 1e-6;
    worst = 0.0;
    if (!near(plant.phase_error(0), first_error, POSITION_TOLERANCE))
      fail($sformatf("first phase error %f, want %f", plant.phase_error(0), first_error));
    for (int sample = 1; sample < cycles * int'(LANES); sample ++) begin
      real step;
      step = wrapped(plant.phase_error(sample) - plant.phase_error(sample - 1)) - per_sample;
      if (step < 0.0) step = -step;
      if (step > worst) worst = step;
    end
    $display("%s: phase drifts %f T per bit (want %f), largest departure %e over %0d bits",
             case_name, wrapped(plant.phase_error(1) - plant.phase_error(0)), per_sample, worst,
             cycles * LANES);
    if (worst > POSITION_TOLERANCE) fail($sformatf("drift departs by %e per bit", worst));
  endtask

  // The testbench unwraps the codes itself and predicts every sample position
  task automatic check_pi(input real ppm);
    longint unwrapped[MAX_CYCLES+PI_LATENCY];
    real rate;
    int first_change;
    int first_jump;
    int wraps_up;
    int wraps_down;
    rate = 1.0 + ppm * 1e-6;
    unwrapped[0] = longint'(pi_codes[0]);
    for (int m = 1; m < cycles + PI_LATENCY; m++) begin
      int delta;
      delta = pi_codes[m] - pi_codes[m-1];
      if (delta > 64) delta -= 128;
      if (delta < -64) delta += 128;
      unwrapped[m] = unwrapped[m-1] + longint'(delta);
    end

    first_change = -1;
    for (int m = 1; m < cycles + PI_LATENCY && first_change < 0; m++)
      if (pi_codes[m] != pi_codes[m-1]) first_change = m;

    first_jump = -1;
    wraps_up   = 0;
    wraps_down = 0;
    for (int sample = 1; sample < cycles * int'(LANES); sample ++) begin
      int  word;
      real want;
      real got;
      word = sample / int'(LANES);
      want = rate;
      if (sample % int'(LANES) == 0)
        want = rate * (1.0 + real'(unwrapped[word] - unwrapped[word-1]) / 128.0);
      got = plant.sample_position(sample) - plant.sample_position(sample - 1);
      if (!near(got, want, POSITION_TOLERANCE))
        fail($sformatf("sample %0d moved %f T from the one before, want %f", sample, got, want));
      if (!near(got, rate, POSITION_TOLERANCE) && first_jump < 0) first_jump = word;
      if (sample % int'(LANES) == 0 && pi_codes[word-1] == 127 && pi_codes[word] == 0) begin
        wraps_up++;
        if (!near(got, rate * (1.0 + 1.0 / 128.0), POSITION_TOLERANCE))
          fail($sformatf("code 127 to 0 moved %f T, want one step", got));
      end
      if (sample % int'(LANES) == 0 && pi_codes[word-1] == 0 && pi_codes[word] == 127) begin
        wraps_down++;
        if (!near(got, rate * (1.0 - 1.0 / 128.0), POSITION_TOLERANCE))
          fail($sformatf("code 0 to 127 moved %f T, want one step back", got));
      end
    end

    // Code m is sampled at edge g - 6 + m and word n leaves at edge g + n
    $display("%s: first new code sampled at edge g + %0d, first moved word driven at edge g + %0d,",
             case_name, first_change - PI_LATENCY, first_jump);
    $display("%s: latency %0d cycles, %0d wraps up and %0d down each moved one step", case_name,
             first_jump - (first_change - PI_LATENCY), wraps_up, wraps_down);
    if (first_change < 0 || first_jump != first_change) fail("PI latency is not 6 cycles");
    if (wraps_up == 0 || wraps_down == 0) fail("the schedule crossed no wrap");
  endtask

  // Replays without the asperity and finds where the two playbacks differ
  task automatic check_asperity();
    logic [LANES-1:0][ADC_W-1:0] with_asperity[MAX_CYCLES];
    real start;
    real stop;
    int first;
    int last;
    int hits;
    start = real'(plant.asperity_start);
    stop  = start + real'(plant.asperity_length);
    for (int n = 0; n < cycles; n++) with_asperity[n] = words[n];
    plant.asperity_on = 1'b0;
    repeat (4) @(negedge clk_ch);
    play();

    first = -1;
    last  = -1;
    hits  = 0;
    for (int sample = 0; sample < cycles * int'(LANES); sample ++) begin
      bit  differs;
      bit  covered;
      real position;
      position = plant.sample_position(sample);
      differs  = with_asperity[sample/LANES][sample%LANES] != words[sample/LANES][sample%LANES];
      covered  = position >= start && position < stop;
      if (differs != covered)
        fail($sformatf(
             "sample %0d at %f T: asperity %s",
             sample,
             position,
             covered ? "missing" : "outside its span"
             ));
      if (differs) begin
        if (first < 0) first = sample;
        last = sample;
        hits++;
      end
    end
    if (first < 0) begin
      fail("no asperity seen");
    end else begin
      $display("%s: asperity on samples %0d to %0d (%0d samples), media bits %f to %f", case_name,
               first, last, hits, plant.sample_position(first), plant.sample_position(last));
    end
  endtask

  // RMS over a bit range against the testbench's own sum of recorded errors
  task automatic check_rms(input int first_bit, input int last_bit);
    real sum;
    int  count;
    real want;
    real got;
    sum   = 0.0;
    count = 0;
    for (int sample = 0; sample < cycles * int'(LANES); sample ++) begin
      real position;
      position = plant.sample_position(sample);
      if (position >= real'(first_bit) && position < real'(last_bit + 1)) begin
        sum = sum + plant.phase_error(sample) ** 2;
        count++;
      end
    end
    want = $sqrt(sum / real'(count));
    got  = plant.rms_phase_error(first_bit, last_bit);
    $display("%s: RMS phase error over bits %0d to %0d is %f T (%0d samples)", case_name,
             first_bit, last_bit, got, count);
    if (count == 0 || !near(got, want, 1e-12))
      fail($sformatf("rms_phase_error gives %f, the samples give %f", got, want));
  endtask

  // Written samples read back equal to the words taken from the port
  task automatic check_dump(input string path);
    int fd;
    int lines;
    string line;
    logic [LANES-1:0][ADC_W-1:0] word;
    plant.write_samples(path);
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    lines = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "%h", word) != 1) $fatal(1, "bad line in %s", path);
      if (lines < cycles && word != words[lines])
        fail($sformatf("written word %0d is %h, the port gave %h", lines, word, words[lines]));
      lines++;
    end
    $fclose(fd);
    if (lines != plant.recorded_samples() / int'(LANES))
      fail($sformatf("%0d words written, %0d recorded", lines, plant.recorded_samples() / LANES));
    $display("%s: %0d written words match the port", case_name, lines);
  endtask

  //--------------------------------------------------------------------------
  // Test
  //--------------------------------------------------------------------------

  initial begin
    errors = 0;
    read_gate = 1'b0;
    pi_code = '0;
    capture_skip = 0;
    cycles = 0;
    if (!$value$plusargs("case=%s", case_name)) $fatal(1, "no +case given");
    case_path = {"dv/tests/cases/plant/", case_name, ".cfg"};
    read_config(case_path);
    if (case_name == "noise") push_capture(capture_path, capture_skip);
    else plant.load_capture(capture_path, capture_skip);
    read_hex_lines(pi_path, cycles + PI_LATENCY, 1'b0);
    read_hex_lines(expected_path, cycles, 1'b1);
    $display("%s: %0d bits loaded, %0d cycles", case_name, plant.written_bits(), cycles);

    play();
    compare_expected();

    case (case_name)
      "static": begin
        check_static_error(plant.start_phase);
        check_rms(0, 191);
      end
      "drift", "drift_neg": begin
        check_drift(plant.freq_ppm, wrapped(plant.start_phase));
        check_rms(100, 227);
      end
      "baseline": check_static_error(wrapped(plant.start_phase));
      "pi": check_pi(plant.freq_ppm);
      "asperity": check_asperity();
      default: ;
    endcase

    if ($value$plusargs("dump=%s", dump_path)) check_dump(dump_path);
    if (plant.pi_model.large_steps != 0) fail("the PI model saw a step over its limit");
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #(longint'(CH_PERIOD) * 40000);
    $fatal(1, "watchdog: no end after 40,000 cycles");
  end

endmodule
