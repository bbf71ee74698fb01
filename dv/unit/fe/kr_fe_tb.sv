// Front-end bring-up testbench: three FIR sizes side by side on one stimulus
module kr_fe_tb;
  timeunit 1ps; timeprecision 1ps;

  import kr_pkg::*;

  localparam int CH_PERIOD = 2083;
  localparam int MAX_WORDS = 16384;
  localparam int LATENCY = 12;
  localparam int DUTS = 3;
  localparam int TAPS[DUTS] = '{8, 12, 16};
  // AGC preset, in record words from the first valid word: four measured
  // words past the largest gate lead and the search margin plus two, and the
  // preset gain from six words after the last of them
  localparam int MEASURE_FIRST = (READ_LEAD_MAX_BITS + SM1_SEARCH_BITS) / LANES + 2;
  localparam int MEASURE_WORDS = 4;
  localparam int PRESET_WORD = MEASURE_FIRST + MEASURE_WORDS - 1 + 6;

  logic clk;
  logic rst_n;
  logic read_gate;
  logic seq_rx_start;
  logic rx_replay;
  profile_t profile;
  logic replay_valid;
  logic [LANES-1:0][ADC_W-1:0] replay_sample;
  logic tap_valid;
  logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] tap_new;
  logic [LANES-1:0][ADC_W-1:0] plant_sample;
  logic [LANES-1:0][ADC_W-1:0] direct_sample;
  logic direct_on;
  logic [LANES-1:0][ADC_W-1:0] adc_sample;

  logic [DUTS-1:0] eq_valid;
  logic [DUTS-1:0] eq_first;
  logic [DUTS-1:0][LANES-1:0][EQ_W-1:0] eq_sample;
  logic [DUTS-1:0][LANES-1:0] eq_erasure;
  logic [DUTS-1:0] ta_flag;

  kr_plant plant (
      .clk_ch    (clk),
      .read_gate (read_gate),
      .pi_code   (7'd0),
      .adc_sample(plant_sample)
  );

  assign adc_sample = direct_on ? direct_sample : plant_sample;

  for (genvar d = 0; d < DUTS; d++) begin : g_dut
    kr_fe #(
        .FIR_TAPS(TAPS[d])
    ) dut (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .adc_sample            (adc_sample),
        .read_gate             (read_gate),
        .seq_rx_start          (seq_rx_start),
        .seq_rx_replay         (rx_replay),
        .seq_rx_profile        (profile),
        .adapt_fe_replay_valid (replay_valid),
        .adapt_fe_replay_sample(replay_sample),
        .adapt_fe_tap_valid    (tap_valid),
        .adapt_fe_tap          (tap_new),
        .fe_eq_valid           (eq_valid[d]),
        .fe_eq_first           (eq_first[d]),
        .fe_eq_sample          (eq_sample[d]),
        .fe_eq_erasure         (eq_erasure[d]),
        .fe_ta_flag            (ta_flag[d])
    );
  end

  initial begin
    clk = 1'b0;
    forever #(CH_PERIOD / 2) clk = ~clk;
  end

  int errors;
  string test_name;
  int edge_count;
  bit check_input_is_agc;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $error("%s", message);
  endfunction

  //--------------------------------------------------------------------------
  // Per-word record, indexed by the edge that takes the word
  //--------------------------------------------------------------------------

  logic [LANES-1:0][ADC_W-1:0] word_in[MAX_WORDS];
  bit word_valid[MAX_WORDS];
  int plant_word[MAX_WORDS];
  int b_word[MAX_WORDS][LANES];
  int a_word[MAX_WORDS][LANES];
  real gain_word[MAX_WORDS];
  bit flag_word[MAX_WORDS];
  int gate_edge;
  int start_edge;
  // Words that must carry the record mark, set by the stimulus
  bit first_word[MAX_WORDS];
  int starts;

  // Valid words. A replay start drops the words that have not left, and the
  // read gate adds no words from a replay start until an edge after the first
  // replayed word samples the gate and the replay both low.
  bit gate_held;
  bit replay_words_seen;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      gate_held = 1'b0;
    end else if (seq_rx_start && rx_replay) begin
      for (int word = edge_count - LATENCY; word < edge_count; word++) begin
        if (word >= 0) word_valid[word] = 1'b0;
      end
      gate_held = 1'b1;
      replay_words_seen = 1'b0;
    end
    if (edge_count < MAX_WORDS) begin
      word_in[edge_count] = replay_valid ? replay_sample : adc_sample;
      word_valid[edge_count] = replay_valid || (read_gate && !gate_held);
      plant_word[edge_count] = gate_edge < 0 ? -1 : edge_count - gate_edge - 1;
    end
    if (gate_held && !(seq_rx_start && rx_replay)) begin
      if (replay_words_seen && !replay_valid && !read_gate) gate_held = 1'b0;
      if (replay_valid) replay_words_seen = 1'b1;
    end
    if (edge_count >= 2) begin
      for (int lane = 0; lane < LANES; lane++) begin
        b_word[edge_count-2][lane] = int'($signed(g_dut[1].dut.u_baseline.sample_s1_q[lane]));
      end
    end
    if (edge_count >= 4) begin
      for (int lane = 0; lane < LANES; lane++) begin
        a_word[edge_count-4][lane] = int'($signed(g_dut[1].dut.u_agc.sample_s3_q[lane]));
      end
    end
    if (edge_count >= 3) begin
      gain_word[edge_count-3] = real'(g_dut[1].dut.u_agc.gain_q) / real'(1 << 20);
    end
    if (edge_count >= LATENCY + 1) begin
      flag_word[edge_count-LATENCY-1] = ta_flag[1];
    end
  end

  // Counted at the falling edge, so every block at a rising edge sees one value
  always @(negedge clk) edge_count++;

  //--------------------------------------------------------------------------
  // FIR reference per size: a direct convolution of the AGC output with the
  // taps the testbench loaded, compared at the latency
  //--------------------------------------------------------------------------

  int checked_words[DUTS];
  int marks_seen[DUTS];

  for (genvar d = 0; d < DUTS; d++) begin : g_ref
    int taps[FIR_TAPS_MAX];
    int fir_input[MAX_WORDS][LANES];
    logic [LANES-1:0][EQ_W-1:0] expected[MAX_WORDS];

    // The working taps reset to the profile's reset taps, the nominal equalizer
    function automatic void reset_taps();
      for (int k = 0; k < FIR_TAPS_MAX; k++) begin
        taps[k] = k < TAPS[d] ? int'($signed(FIR_NOMINAL_TAPS[TAPS[d]-FIR_TAPS_MIN][k])) : 0;
      end
    endfunction

    initial reset_taps();

    always @(posedge clk) begin
      int word;
      int now;
      now  = edge_count;

      // AGC output of the word at the multiply stage
      word = now - 4;
      if (word >= 0 && word < MAX_WORDS) begin
        for (int lane = 0; lane < LANES; lane++) begin
          int probe;
          probe = int'($signed(g_dut[d].dut.u_agc.sample_s3_q[lane]));
          if (check_input_is_agc) begin
            fir_input[word][lane] = int'($signed(word_in[word][lane]));
            if (probe != fir_input[word][lane]) begin
              fail($sformatf(
                   "FIR_TAPS %0d word %0d lane %0d: AGC output %0d, input %0d",
                   TAPS[d],
                   word,
                   lane,
                   probe,
                   fir_input[word][lane]
                   ));
            end
          end else begin
            fir_input[word][lane] = probe;
          end
        end
        for (int lane = 0; lane < LANES; lane++) begin
          longint sum;
          longint rounded;
          sum = 0;
          for (int k = 0; k < TAPS[d]; k++) begin
            int n;
            n = 8 * word + lane - k;
            if (n >= 0) sum += longint'(taps[k]) * longint'(fir_input[n/8][n%8]);
          end
          rounded = (sum + 128) >>> 8;
          if (rounded > 127) rounded = 127;
          if (rounded < -128) rounded = -128;
          expected[word][lane] = EQ_W'(rounded);
        end
      end

      // Loads sampled at this edge apply from the word taken three edges earlier
      if (!rst_n) begin
        reset_taps();
      end else if (seq_rx_start) begin
        for (int k = 0; k < FIR_TAPS_MAX; k++) taps[k] = int'($signed(profile.fir_tap[k]));
      end else if (tap_valid) begin
        for (int k = 0; k < FIR_TAPS_MAX; k++) taps[k] = int'($signed(tap_new[k]));
      end

      // Output of the word taken LATENCY + 1 edges ago
      word = now - LATENCY - 1;
      if (word >= 2 && word < MAX_WORDS && rst_n) begin
        if (eq_valid[d] !== word_valid[word]) begin
          fail($sformatf(
               "FIR_TAPS %0d word %0d: fe_eq_valid %b, expected %b",
               TAPS[d],
               word,
               eq_valid[d],
               word_valid[word]
               ));
        end
        if (eq_first[d] !== first_word[word]) begin
          fail($sformatf(
               "FIR_TAPS %0d word %0d: fe_eq_first %b, expected %b",
               TAPS[d],
               word,
               eq_first[d],
               first_word[word]
               ));
        end
        marks_seen[d] += int'(eq_first[d] === 1'b1);
        if (eq_sample[d] !== expected[word]) begin
          fail($sformatf(
               "FIR_TAPS %0d word %0d: fe_eq_sample %h, expected %h",
               TAPS[d],
               word,
               eq_sample[d],
               expected[word]
               ));
        end
        if (eq_erasure[d] !== eq_erasure[1] || ta_flag[d] !== ta_flag[1]) begin
          fail($sformatf("FIR_TAPS %0d word %0d: flags differ from FIR_TAPS 12", TAPS[d], word));
        end
        checked_words[d]++;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Stimulus helpers
  //--------------------------------------------------------------------------

  task automatic tick(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  function automatic profile_t default_profile();
    profile_t value;
    value = '0;
    value.fir_tap[FIR_TAPS_MAX/2] = 10'h100;
    value.target = 40'h00_1028_2810;
    value.agc_gain_init = 12'h100;
    value.agc_shift = 4'd6;
    value.agc_amplitude = 7'd64;
    value.baseline_shift = 4'd8;
    value.ta_threshold = 7'd100;
    value.ta_guard_before = 8'd8;
    value.ta_guard_after = 8'd8;
    return value;
  endfunction

  task automatic reset_all();
    rst_n = 1'b0;
    read_gate = 1'b0;
    seq_rx_start = 1'b0;
    rx_replay = 1'b0;
    replay_valid = 1'b0;
    replay_sample = '0;
    tap_valid = 1'b0;
    tap_new = '0;
    direct_on = 1'b0;
    direct_sample = '0;
    gate_edge = -1;
    start_edge = -1;
    tick(4);
    rst_n = 1'b1;
    tick(4);
  endtask

  // Preamble then random NRZ, written into the plant
  task automatic write_sector(input int data_bits);
    plant.clear_write();
    for (int bit_index = 0; bit_index < int'(PREAMBLE_BITS); bit_index++) begin
      plant.push_bit(bit_index % 4 < 2, 0);
    end
    for (int bit_index = 0; bit_index < data_bits; bit_index++) begin
      plant.push_bit(1'($urandom), 0);
    end
  endtask

  // Read gate with the sequencer's start two edges after the gate is sampled
  task automatic read_sector(input int cycles);
    read_gate = 1'b1;
    @(posedge clk);
    gate_edge = edge_count;
    first_word[gate_edge] = 1'b1;
    @(negedge clk);
    @(negedge clk);
    seq_rx_start = 1'b1;
    starts++;
    @(posedge clk);
    start_edge = edge_count;
    @(negedge clk);
    seq_rx_start = 1'b0;
    tick(cycles);
    read_gate = 1'b0;
    tick(LATENCY + 4);
  endtask

  function automatic real rms_of(input int first, input int last, input bit use_agc);
    real sum;
    int  count;
    sum   = 0.0;
    count = 0;
    for (int word = first; word <= last; word++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        real value;
        value = use_agc ? real'(a_word[word][lane]) : real'(b_word[word][lane]);
        sum += value * value;
        count++;
      end
    end
    return $sqrt(sum / real'(count));
  endfunction

  //--------------------------------------------------------------------------
  // fir: loops idle, so the AGC output is the input word itself
  //--------------------------------------------------------------------------

  task automatic test_fir();
    profile = default_profile();
    profile.ta_threshold = '0;
    check_input_is_agc = 1'b1;
    direct_on = 1'b1;
    for (int cycle = 0; cycle < 3000; cycle++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int pick;
        pick = $urandom_range(0, 9);
        direct_sample[lane] = pick == 0 ? 7'h3F : pick == 1 ? 7'h40 : 7'($urandom);
        replay_sample[lane] = 7'($urandom);
      end
      read_gate = $urandom_range(0, 3) != 0;
      replay_valid = $urandom_range(0, 7) == 0;
      tap_valid = 1'b0;
      if ($urandom_range(0, 60) == 0) begin
        tap_valid = 1'b1;
        for (int k = 0; k < FIR_TAPS_MAX; k++) begin
          tap_new[k] = $urandom_range(0, 3) == 0 ? 10'($urandom) : 10'($urandom_range(0, 96) - 48);
        end
      end
      tick(1);
    end
    tap_valid = 1'b0;
    read_gate = 1'b0;
    replay_valid = 1'b0;
    tick(LATENCY + 4);
    for (int d = 0; d < DUTS; d++) begin
      if (checked_words[d] < 2900) fail($sformatf("only %0d words checked", checked_words[d]));
    end
    $display("fir: %0d words compared per size, latency %0d cycles", checked_words[0], LATENCY);
  endtask

  //--------------------------------------------------------------------------
  // agc: preset and tracking at three amplitudes
  //--------------------------------------------------------------------------

  task automatic test_agc();
    real amplitudes[3] = '{0.5, 1.0, 1.6};
    int data_bits = 4000;
    int cycles;
    write_sector(data_bits);
    cycles = (PREAMBLE_BITS + data_bits) / LANES;
    profile = default_profile();
    profile.fir_tap = '0;
    profile.fir_tap[3] = 10'h080;
    check_input_is_agc = 1'b0;
    for (int run = 0; run < 3; run++) begin
      int  first;
      int  settle;
      real target;
      real preamble_rms;
      real data_rms;
      real raw_rms;
      real exact_gain;
      real preset_gain;
      real final_gain;
      real jitter;
      plant.amplitude = amplitudes[run];
      plant.awgn_on = run == 1;
      plant.snr_db = 24.0;
      read_sector(cycles);
      first = gate_edge;
      target = real'(profile.agc_amplitude);

      // preset gain from the words measured, against the exact T / RMS
      raw_rms = rms_of(first + MEASURE_FIRST, first + MEASURE_FIRST + MEASURE_WORDS - 1, 1'b0);
      exact_gain = target / raw_rms;
      preset_gain = gain_word[first+PRESET_WORD];
      // record words 21 to 25 hold preamble samples only, at media bits 144 to
      // 184 with the plant's default gate offset of 16 bits
      preamble_rms = rms_of(first + PRESET_WORD, first + PRESET_WORD + 4, 1'b1);
      data_rms = rms_of(first + 300, first + cycles - 40, 1'b1);

      // the word before PRESET_WORD still has the initial gain
      for (int word = PRESET_WORD - 1; word <= PRESET_WORD; word++) begin
        int gain_code;
        gain_code = word < PRESET_WORD ? int'(profile.agc_gain_init) : int'(preset_gain * 256.0);
        for (int lane = 0; lane < LANES; lane++) begin
          int expected;
          expected = (b_word[first+word][lane] * gain_code + 128) >>> 8;
          if (expected > 255) expected = 255;
          if (expected < -256) expected = -256;
          if (a_word[first+word][lane] != expected) begin
            fail($sformatf(
                 "word %0d lane %0d: AGC output %0d, expected %0d with gain %0d",
                 word,
                 lane,
                 a_word[first+word][lane],
                 expected,
                 gain_code
                 ));
          end
        end
      end

      // settling: the last word whose gain is more than 2% off the final gain
      final_gain = 0.0;
      for (int word = first + cycles - 240; word < first + cycles - 40; word++) begin
        final_gain += gain_word[word] / 200.0;
      end
      settle = 0;
      for (int word = first + cycles - 40; word >= first; word--) begin
        if (gain_word[word] < 0.98 * final_gain || gain_word[word] > 1.02 * final_gain) begin
          settle = word + 1 - first;
          break;
        end
      end
      $display("agc: amplitude %0.2f: preset gain %0.3f (exact %0.3f, error %0.2f%%),",
               amplitudes[run], preset_gain, exact_gain, 100.0 * (preset_gain / exact_gain - 1.0));
      $display("     RMS of AGC output: preamble after preset %0.2f, data %0.2f, target %0.0f,",
               preamble_rms, data_rms, target);
      jitter = 0.0;
      for (int word = first + cycles - 240; word < first + cycles - 40; word++) begin
        jitter += (gain_word[word] - final_gain) * (gain_word[word] - final_gain) / 200.0;
      end
      jitter = $sqrt(jitter) / final_gain;
      $display(
          "     final gain %0.3f (RMS deviation %0.2f%%), within 2%% of it from word %0d (bit %0d)",
          final_gain, 100.0 * jitter, settle, 8 * settle);
      if (preset_gain / exact_gain > 1.02 || preset_gain / exact_gain < 0.98)
        fail($sformatf("preset gain %f, exact %f", preset_gain, exact_gain));
      if (preamble_rms < 0.95 * target || preamble_rms > 1.05 * target)
        fail($sformatf("preamble RMS %f after the preset", preamble_rms));
      if (data_rms < 0.95 * target || data_rms > 1.05 * target)
        fail($sformatf("data RMS %f against target %f", data_rms, target));
    end
  endtask

  //--------------------------------------------------------------------------
  // baseline: the same sector with and without wander
  //--------------------------------------------------------------------------

  task automatic test_baseline();
    int data_bits = 4000;
    int cycles;
    int first[2];
    real input_sum;
    real left_sum;
    int count;
    real ratio;
    write_sector(data_bits);
    cycles = (PREAMBLE_BITS + data_bits) / LANES;
    profile = default_profile();
    profile.baseline_shift = 4'd4;
    check_input_is_agc = 1'b0;
    for (int run = 0; run < 2; run++) begin
      plant.baseline_mode = run == 0 ? 0 : 1;
      plant.baseline_amp = 0.2;
      plant.baseline_period = 4000.0;
      read_sector(cycles);
      first[run] = start_edge;
    end
    input_sum = 0.0;
    left_sum = 0.0;
    count = 0;
    for (int word = 64; word < cycles - 40; word++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        real injected;
        real left;
        injected = real'($signed(word_in[first[1]+word][lane])) -
            real'($signed(word_in[first[0]+word][lane]));
        left = real'(b_word[first[1]+word][lane] - b_word[first[0]+word][lane]);
        input_sum += injected * injected;
        left_sum += left * left;
        count++;
      end
    end
    ratio = $sqrt(left_sum / input_sum);
    $display("baseline: wander RMS %0.2f LSB at the input, %0.2f LSB after restoration (%0.2f)",
             $sqrt(input_sum / count), $sqrt(left_sum / count), ratio);
    if (ratio > 0.35) fail($sformatf("baseline wander left %f of the input", ratio));
  endtask

  //--------------------------------------------------------------------------
  // asperity: a 1,000-bit asperity with the default guards
  //--------------------------------------------------------------------------

  task automatic test_asperity(input real decay, input int threshold);
    int  data_bits = 3200;
    int  cycles;
    int  asperity_bit = 1200;
    int  asperity_bits = 1000;
    int  first_inside;
    int  last_inside;
    int  first_flag;
    int  last_flag;
    int  stray;
    int  missed;
    real gain_before;
    real gain_after;
    write_sector(data_bits);
    cycles = (PREAMBLE_BITS + data_bits) / LANES;
    profile = default_profile();
    profile.ta_threshold = 7'(threshold);
    check_input_is_agc = 1'b0;
    plant.awgn_on = 1'b1;
    plant.snr_db = 24.0;
    plant.asperity_on = 1'b1;
    plant.asperity_start = asperity_bit;
    plant.asperity_length = asperity_bits;
    plant.asperity_amp = 1.0;
    plant.asperity_decay = decay;
    read_sector(cycles);

    // words with a sample inside the asperity, from the plant's positions
    first_inside = -1;
    last_inside  = -1;
    for (int word = start_edge; word < start_edge + cycles; word++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        real position;
        position = plant.sample_position(LANES * plant_word[word] + lane);
        if (position >= asperity_bit && position < asperity_bit + asperity_bits) begin
          if (first_inside < 0) first_inside = word;
          last_inside = word;
        end
      end
    end

    first_flag = -1;
    last_flag = -1;
    stray = 0;
    missed = 0;
    for (int word = start_edge; word < start_edge + cycles; word++) begin
      if (flag_word[word]) begin
        if (first_flag < 0) first_flag = word;
        last_flag = word;
        if (word < first_inside - 9 || word > last_inside + 10) stray++;
      end else if (word >= first_inside && word <= last_inside) begin
        missed++;
      end
    end
    gain_before = gain_word[first_inside-1];
    gain_after  = gain_word[last_inside+8];
    $display("asperity: decay %0.0f T, threshold %0d: inside words %0d to %0d (%0d words)", decay,
             threshold, first_inside - start_edge, last_inside - start_edge,
             last_inside - first_inside + 1);
    $display("     flagged words %0d to %0d: %0d before, %0d after, %0d missed inside, %0d stray",
             first_flag - start_edge, last_flag - start_edge, first_inside - first_flag,
             last_flag - last_inside, missed, stray);
    $display("     gain %0.4f before the asperity, %0.4f at the end of the hold", gain_before,
             gain_after);
    if (missed != 0) fail($sformatf("%0d words inside the asperity not flagged", missed));
    if (stray != 0) fail($sformatf("%0d words flagged away from the asperity", stray));
    if (first_inside - first_flag < 7 || first_inside - first_flag > 8)
      fail($sformatf("guard before covers %0d words", first_inside - first_flag));
    if (last_flag - last_inside < 8 || last_flag - last_inside > 9)
      fail($sformatf("guard after covers %0d words", last_flag - last_inside));
    if (gain_after / gain_before > 1.02 || gain_after / gain_before < 0.98)
      fail($sformatf("gain moved from %f to %f across the asperity", gain_before, gain_after));
    plant.asperity_on = 1'b0;
  endtask

  //--------------------------------------------------------------------------
  // preset: the AGC preset at gate leads 0, 16 and 64 bits, in a read and in
  // a replay of its record, against the table arithmetic of the specification
  //--------------------------------------------------------------------------

  // Preset gain code from the restored samples of the measured words
  function automatic int expected_preset(input int first, input int amplitude, input int init);
    longint energy;
    int mean;
    int scaled;
    int shift;
    int index;
    int root;
    int gain;
    energy = 0;
    for (
        int word = first + MEASURE_FIRST; word < first + MEASURE_FIRST + MEASURE_WORDS; word++
    ) begin
      for (int lane = 0; lane < LANES; lane++) begin
        energy += longint'(b_word[word][lane]) * longint'(b_word[word][lane]);
      end
    end
    mean = int'(energy >> 5);
    if (mean > 16383) mean = 16383;
    if (mean == 0) return init;
    shift  = 0;
    scaled = mean;
    while (scaled < 4096 && shift < 6) begin
      shift++;
      scaled = scaled * 4;
    end
    index = scaled >>> 8;
    root  = int'($floor(4096.0 / $sqrt(real'(index) + 0.5) + 0.5));
    gain  = (amplitude * root * (1 << shift)) >>> 8;
    return gain > 4095 ? 4095 : gain;
  endfunction

  // AGC output of the words on either side of the preset against the gain codes
  task automatic check_preset_words(input string run, input int first, input int init,
                                    input int gain);
    for (int word = PRESET_WORD - 1; word <= PRESET_WORD; word++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        int code;
        int expected;
        code = word < PRESET_WORD ? init : gain;
        expected = (b_word[first+word][lane] * code + 128) >>> 8;
        if (expected > 255) expected = 255;
        if (expected < -256) expected = -256;
        if (a_word[first+word][lane] != expected) begin
          fail($sformatf(
               "%s: record word %0d lane %0d: AGC output %0d, expected %0d with gain %0d",
               run,
               word,
               lane,
               a_word[first+word][lane],
               expected,
               code
               ));
        end
      end
    end
  endtask

  task automatic test_preset();
    int leads[3] = '{0, 16, 64};
    int data_bits = 512;
    int cycles;
    int amplitude;
    int init;
    logic [LANES-1:0][ADC_W-1:0] record[];
    profile = default_profile();
    check_input_is_agc = 1'b0;
    amplitude = int'(profile.agc_amplitude);
    init = int'(profile.agc_gain_init);
    plant.awgn_on = 1'b1;
    plant.snr_db = 24.0;
    write_sector(data_bits);
    foreach (leads[run]) begin
      int  read_first;
      int  replay_first;
      int  read_gain;
      int  replay_gain;
      real lowest;
      real highest;
      plant.gate_offset = leads[run];
      cycles = (leads[run] + int'(PREAMBLE_BITS) + data_bits) / LANES;

      // Read
      read_sector(cycles);
      read_first = gate_edge;
      record = new[cycles];
      foreach (record[word]) record[word] = word_in[read_first+word];

      // The measured samples must lie in the preamble. Record word w holds
      // the plant's samples 8 (w - 1) to 8 w - 1, because the word taken at
      // the gate edge is still the plant's output from before the gate.
      lowest  = plant.sample_position(LANES * (MEASURE_FIRST - 1));
      highest = plant.sample_position(LANES * (MEASURE_FIRST + MEASURE_WORDS - 1) - 1);
      if (lowest < 0.0 || highest >= real'(PREAMBLE_BITS))
        fail($sformatf(
             "lead %0d: measured media positions %0.1f to %0.1f leave the preamble",
             leads[run],
             lowest,
             highest
             ));
      read_gain = expected_preset(read_first, amplitude, init);
      check_preset_words($sformatf("lead %0d read", leads[run]), read_first, init, read_gain);

      // Replay of the same record, words from the fourth edge after the start
      seq_rx_start = 1'b1;
      rx_replay = 1'b1;
      starts++;
      @(negedge clk);
      seq_rx_start = 1'b0;
      rx_replay = 1'b0;
      tick(3);
      replay_valid = 1'b1;
      foreach (record[word]) begin
        replay_sample = record[word];
        if (word == 0) begin
          @(posedge clk);
          replay_first = edge_count;
          first_word[replay_first] = 1'b1;
          @(negedge clk);
        end else begin
          tick(1);
        end
      end
      replay_valid  = 1'b0;
      replay_sample = '0;
      tick(LATENCY + 4);
      replay_gain = expected_preset(replay_first, amplitude, init);
      check_preset_words($sformatf("lead %0d replay", leads[run]), replay_first, init, replay_gain);
      for (int word = MEASURE_FIRST; word < MEASURE_FIRST + MEASURE_WORDS; word++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (b_word[read_first+word][lane] != b_word[replay_first+word][lane])
            fail($sformatf(
                 "lead %0d: record word %0d lane %0d restored as %0d in the read, %0d in the replay",
                 leads[run],
                 word,
                 lane,
                 b_word[read_first+word][lane],
                 b_word[replay_first+word][lane]
                 ));
        end
      end
      if (read_gain != replay_gain)
        fail($sformatf(
             "lead %0d: preset gain %0d in the read, %0d in the replay",
             leads[run],
             read_gain,
             replay_gain
             ));
      $display(
          "preset: lead %0d bits: record words %0d to %0d at media bits %0.1f to %0.1f, gain %0d read, %0d replay",
          leads[run], MEASURE_FIRST, MEASURE_FIRST + MEASURE_WORDS - 1, lowest, highest, read_gain,
          replay_gain);
    end
    plant.awgn_on = 1'b0;
    plant.gate_offset = 16;
  endtask

  //--------------------------------------------------------------------------
  // reset_mid: a reset inside an asperity, then a sector from the first cycle
  // after it, against the same sector read by the fresh unit
  //--------------------------------------------------------------------------

  localparam int RESET_AT = 200;
  localparam int RESET_CYCLES = 20;

  bit out_valid_word[DUTS][MAX_WORDS];
  logic [LANES-1:0][EQ_W-1:0] out_sample_word[DUTS][MAX_WORDS];
  logic [LANES-1:0] out_erasure_word[DUTS][MAX_WORDS];

  always @(posedge clk) begin
    int word;
    word = edge_count - LATENCY - 1;
    if (word >= 0 && word < MAX_WORDS) begin
      for (int d = 0; d < DUTS; d++) begin
        out_valid_word[d][word]   = eq_valid[d];
        out_sample_word[d][word]  = eq_sample[d];
        out_erasure_word[d][word] = eq_erasure[d];
      end
    end
  end

  function automatic bit outputs_idle();
    for (int d = 0; d < DUTS; d++) begin
      if (eq_valid[d] !== 1'b0 || eq_erasure[d] !== '0 || ta_flag[d] !== 1'b0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic test_reset_mid();
    int data_bits = 3200;
    int cycles;
    int fresh_gate;
    int again_gate;
    int release_edge;
    int busy;
    int differ;
    int differ_sample;
    int flagged[2];
    write_sector(data_bits);
    cycles = (PREAMBLE_BITS + data_bits) / LANES;
    profile = default_profile();
    check_input_is_agc = 1'b0;
    plant.asperity_on = 1'b1;
    plant.asperity_start = 1200;
    plant.asperity_length = 1000;
    plant.asperity_amp = 1.0;
    plant.asperity_decay = 0.0;

    // Fresh unit
    read_sector(cycles);
    fresh_gate = gate_edge;

    // The same sector cut by a reset while the asperity is flagged
    read_gate  = 1'b1;
    @(posedge clk);
    first_word[edge_count] = 1'b1;
    @(negedge clk);
    @(negedge clk);
    seq_rx_start = 1'b1;
    starts++;
    @(negedge clk);
    seq_rx_start = 1'b0;
    tick(RESET_AT);
    $display("reset_mid: reset %0d cycles after the start, ta_flag %b, fe_eq_valid %b", RESET_AT,
             ta_flag[1], eq_valid[1]);
    if (ta_flag[1] !== 1'b1) fail("the reset does not fall inside the flagged span");
    // The plant keeps playing the cut sector through the reset. Its word at
    // the next gate edge would reach the detector's 16-sample window and
    // could flag the first words, so we hold the ADC quiet, as before the
    // fresh read, until that edge.
    rst_n = 1'b0;
    read_gate = 1'b0;
    direct_sample = '0;
    direct_on = 1'b1;
    busy = 0;
    #1;
    if (!outputs_idle()) busy++;
    repeat (RESET_CYCLES) begin
      tick(1);
      if (!outputs_idle()) busy++;
    end
    if (busy != 0) fail($sformatf("outputs active in %0d cycles of the reset", busy));

    // Gate in the first cycle after the reset, start as the sequencer gives it
    rst_n = 1'b1;
    release_edge = edge_count;
    fork
      read_sector(cycles);
      begin
        @(posedge clk);
        @(negedge clk);
        direct_on = 1'b0;
      end
    join
    again_gate = gate_edge;

    // Nothing leaves for the words taken from the reset to the gate
    busy = 0;
    for (int word = release_edge - RESET_CYCLES; word < again_gate; word++) begin
      for (int d = 0; d < DUTS; d++) begin
        if (out_valid_word[d][word] || out_erasure_word[d][word] != '0) busy++;
      end
    end
    if (busy != 0) fail($sformatf("%0d outputs active between the reset and the gate", busy));

    // Every word of the sector as the fresh unit gave it. The word taken at
    // the gate edge is still the plant's output from before the gate, which
    // differs between the two runs, and the FIR history reaches one word
    // further back, so samples are compared from the second word on.
    differ = 0;
    differ_sample = 0;
    flagged = '{0, 0};
    for (int k = 0; k < cycles; k++) begin
      int fresh;
      int again;
      fresh = fresh_gate + k;
      again = again_gate + k;
      flagged[0] += int'(flag_word[fresh]);
      flagged[1] += int'(flag_word[again]);
      if (flag_word[fresh] != flag_word[again] || gain_word[fresh] != gain_word[again]) differ++;
      for (int lane = 0; lane < LANES; lane++) begin
        if (k >= 1 && (b_word[fresh][lane] != b_word[again][lane] ||
                       a_word[fresh][lane] != a_word[again][lane]))
          differ++;
      end
      for (int d = 0; d < DUTS; d++) begin
        if (out_valid_word[d][fresh] != out_valid_word[d][again] ||
            out_erasure_word[d][fresh] != out_erasure_word[d][again])
          differ++;
        if (k >= 2 && out_sample_word[d][fresh] != out_sample_word[d][again]) differ_sample++;
      end
    end
    $display("reset_mid: %0d words compared per size, %0d flagged fresh, %0d after the reset",
             cycles, flagged[0], flagged[1]);
    $display("reset_mid: %0d differences in valid, flags, b, a and gain, %0d in samples", differ,
             differ_sample);
    if (flagged[0] == 0) fail("the asperity was not flagged");
    if (differ != 0 || differ_sample != 0)
      fail("the sector after the reset differs from the fresh one");
    plant.asperity_on = 1'b0;
  endtask

  //--------------------------------------------------------------------------
  // first: record marks of back-to-back reads with every low time from 1 to
  // 12 cycles, of gates that start nothing, and of replays, with words of
  // the other kind of record still in flight at each start
  //--------------------------------------------------------------------------

  // Read gate sampled high for `high` edges, then low for `low` edges. A
  // start comes two edges after the gate is first sampled, as the sequencer
  // gives it, and the word of that first edge must carry the mark.
  task automatic gate_for(input int high, input int low, input bit start);
    read_gate = 1'b1;
    @(posedge clk);
    if (start) first_word[edge_count] = 1'b1;
    @(negedge clk);
    for (int k = 1; k < high; k++) begin
      seq_rx_start = start && (k == 2);
      starts += int'(start && (k == 2));
      tick(1);
    end
    seq_rx_start = 1'b0;
    read_gate = 1'b0;
    tick(low);
  endtask

  // Replay of random words that starts `delay` edges after its start. A read
  // gate that the sequencer ignores rises `gate_at` words into the replay.
  task automatic replay_for(input int words, input int delay, input int gate_at);
    seq_rx_start = 1'b1;
    rx_replay = 1'b1;
    starts++;
    tick(1);
    seq_rx_start = 1'b0;
    rx_replay = 1'b0;
    tick(delay);
    replay_valid = 1'b1;
    for (int word = 0; word < words; word++) begin
      for (int lane = 0; lane < LANES; lane++) replay_sample[lane] = 7'($urandom);
      read_gate = (word >= gate_at) && (word < gate_at + 30);
      if (word == 0) begin
        @(posedge clk);
        first_word[edge_count] = 1'b1;
        @(negedge clk);
      end else begin
        tick(1);
      end
    end
    replay_valid = 1'b0;
    replay_sample = '0;
    read_gate = 1'b0;
  endtask

  // Replay of `words` random words whose first word is taken `delay` + 1 edges
  // after its start edge, with a read gate that the sequencer ignores sampled
  // high from `gate_on` to `gate_off` - 1 edges after the start edge (negative
  // before it). The gate's words must not leave. The task returns after the
  // edge that follows both the last replayed word and the gate.
  task automatic replay_gated(input int words, input int delay, input int gate_on,
                              input int gate_off);
    int first;
    int last;
    first = delay + 1;
    last  = delay + words;
    for (int k = gate_on < 0 ? gate_on : 0; k <= (gate_off > last ? gate_off : last + 1); k++) begin
      seq_rx_start = k == 0;
      rx_replay = k == 0;
      starts += int'(k == 0);
      replay_valid = k >= first && k <= last;
      for (int lane = 0; lane < LANES; lane++) begin
        replay_sample[lane] = replay_valid ? 7'($urandom) : 7'd0;
      end
      read_gate = k >= gate_on && k < gate_off;
      @(posedge clk);
      if (k == first) first_word[edge_count] = 1'b1;
      @(negedge clk);
    end
    seq_rx_start = 1'b0;
    rx_replay = 1'b0;
    replay_valid = 1'b0;
    replay_sample = '0;
    read_gate = 1'b0;
  endtask

  task automatic test_first();
    profile = default_profile();
    check_input_is_agc = 1'b0;
    plant.awgn_on = 1'b1;
    plant.snr_db = 20.0;
    write_sector(4000);

    // A gate that starts nothing
    gate_for(60, 5, 1'b0);

    // Back-to-back reads at every low time, the earlier gate's last words
    // still in the pipeline at each start
    for (int low = 1; low <= 12; low++) begin
      gate_for($urandom_range(120, 30), low, 1'b1);
    end
    gate_for(40, 3, 1'b0);
    gate_for(50, LATENCY + 4, 1'b1);

    // Replay right behind a read's words, a read from the second edge after
    // the replay's last word, and a replay with an ignored read gate inside it
    gate_for(80, 1, 1'b1);
    replay_for(200, 3, 1000);
    tick(1);
    gate_for(60, 2, 1'b1);
    replay_for(150, 5, 40);
    tick(1);
    gate_for(70, LATENCY + 4, 1'b1);

    // Gates around a replay: over its start and first words, from its middle
    // past its end, and rising with its last word and the edge after it. A
    // read follows each from the second edge after the replay's last word or
    // the first edge after the gate is seen low, the earliest that the
    // sequencer starts one.
    replay_gated(120, 3, -20, 10);
    gate_for(60, 1, 1'b1);
    replay_gated(120, 3, 1, 2);
    gate_for(60, 1, 1'b1);
    replay_gated(150, 3, 60, 190);
    gate_for(60, 1, 1'b1);
    replay_gated(100, 3, 103, 140);
    gate_for(60, 1, 1'b1);
    replay_gated(100, 3, 104, 110);
    gate_for(60, 1, 1'b1);
    replay_gated(100, 3, 120, 130);
    tick(1);
    gate_for(70, LATENCY + 4, 1'b1);

    plant.awgn_on = 1'b0;
    $display("first: %0d starts, %0d marks from each size", starts, marks_seen[0]);
  endtask

  //--------------------------------------------------------------------------
  // Main
  //--------------------------------------------------------------------------

  initial begin
    int seed;
    errors = 0;
    starts = 0;
    edge_count = 0;
    profile = default_profile();
    check_input_is_agc = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fir";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    reset_all();
    case (test_name)
      "fir": test_fir();
      "agc": test_agc();
      "baseline": test_baseline();
      "reset_mid": test_reset_mid();
      "preset": test_preset();
      "first": test_first();
      "asperity": begin
        test_asperity(0.0, 100);
        test_asperity(1500.0, 80);
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    for (int d = 0; d < DUTS; d++) begin
      if (checked_words[d] == 0) fail("no output word was compared");
      if (marks_seen[d] != starts)
        fail($sformatf(
             "FIR_TAPS %0d: %0d record marks for %0d starts", TAPS[d], marks_seen[d], starts));
    end
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
