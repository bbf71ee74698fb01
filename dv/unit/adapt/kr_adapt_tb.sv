// Adaptation unit testbench
module kr_adapt_tb #(
    parameter int TAPS  = 12,
    parameter int LLR_W = 6
);
  timeunit 1ps; timeprecision 1ps;

  import kr_pkg::*;

  localparam int CH_PERIOD = 2083;
  localparam int DEPTH = FULL_RATE_CYCLES;
  localparam int BINS = 16;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int DECISION_LATENCY = 5;

  localparam logic [11:0] A_CTRL = 12'h800;
  localparam logic [11:0] A_STATUS = 12'h804;
  localparam logic [11:0] A_HIST0 = 12'h900;
  localparam logic [31:0] CTRL_ARM = 32'h1;
  localparam logic [31:0] CTRL_CLEAR = 32'h2;
  localparam logic [31:0] CTRL_HIST_CLEAR = 32'h10;

  logic clk;
  logic rst_n;
  logic reg_valid;
  logic reg_ready;
  reg_req_t reg_req;
  logic rsp_valid;
  reg_rsp_t rsp;
  logic [LANES-1:0][ADC_W-1:0] adc_sample;
  logic read_gate;
  logic rx_start;
  rx_cmd_t rx_cmd;
  logic replay_busy;
  logic replay_valid;
  logic [LANES-1:0][ADC_W-1:0] replay_sample;
  logic eq_valid;
  logic eq_first;
  logic [LANES-1:0][EQ_W-1:0] eq_sample;
  logic adapt_valid;
  logic [LANES-1:0] adapt_decision;
  logic [LANES-1:0][EQ_W-1:0] adapt_error;
  logic tap_valid;
  logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] tap;
  profile_t profile;
  logic [LANES-1:0][ADC_W+1:0] adapt_sample;
  logic ta_flag;
  logic target_apply;
  logic [TARGET_TAPS-1:0][TARGET_W-1:0] target;
  logic llr_valid;
  logic llr_ready;
  logic [2*LANES-1:0][LLR_W-1:0] llr;

  kr_adapt #(
      .FIR_TAPS        (TAPS),
      .LLR_W           (LLR_W),
      .DECISION_LATENCY(DECISION_LATENCY)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_adapt_reg_valid   (reg_valid),
      .adapt_seq_reg_ready   (reg_ready),
      .seq_adapt_reg_req     (reg_req),
      .adapt_seq_rsp_valid   (rsp_valid),
      .adapt_seq_rsp         (rsp),
      .adc_sample            (adc_sample),
      .read_gate             (read_gate),
      .seq_rx_start          (rx_start),
      .seq_rx_cmd            (rx_cmd),
      .seq_rx_profile        (profile),
      .rx_seq_replay_busy    (replay_busy),
      .adapt_fe_replay_valid (replay_valid),
      .adapt_fe_replay_sample(replay_sample),
      .fe_adapt_sample       (adapt_sample),
      .fe_eq_valid           (eq_valid),
      .fe_eq_first           (eq_first),
      .fe_eq_sample          (eq_sample),
      .fe_ta_flag            (ta_flag),
      .tr_adapt_valid        (adapt_valid),
      .tr_adapt_decision     (adapt_decision),
      .tr_adapt_error        (adapt_error),
      .adapt_fe_tap_valid    (tap_valid),
      .adapt_fe_tap          (tap),
      .adapt_rx_target_apply (target_apply),
      .adapt_rx_target       (target),
      .idet_sync_valid       (llr_valid),
      .idet_sync_ready       (llr_ready),
      .idet_sync_llr         (llr)
  );

  int errors = 0;
  longint edge_count = 0;

  initial begin
    clk = 1'b0;
    forever #(CH_PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    if (edge_count > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles", edge_count);
      $finish;
    end
  end

  // Every ADC word with the gate it was sampled with, by edge number
  logic [LANES*ADC_W-1:0] adc_history[longint];
  bit gate_history[longint];

  always @(posedge clk) begin
    adc_history[edge_count+1]  = adc_sample;
    gate_history[edge_count+1] = read_gate;
  end

  always @(negedge clk) begin
    adc_sample <= (LANES * ADC_W)'({$urandom, $urandom});
  end

  // Number of the next rising edge, seen from a falling edge
  function automatic longint next_edge();
    return edge_count + 1;
  endfunction

  // Tap port stays idle while the LMS is off, which is the case outside the LMS test
  bit lms_on;
  int trace_fd;
  always @(negedge clk) begin
    if (rst_n && !lms_on && tap_valid !== 1'b0) begin
      $error("tap port not idle");
      errors++;
    end
  end

  // Register access. The request is taken at edge A, the response is driven
  // at edge A + 1.
  task automatic reg_issue(input logic [11:0] addr, input bit write, input logic [31:0] wdata,
                           input logic [3:0] strb, output longint taken_edge);
    reg_valid <= 1'b1;
    reg_req   <= '{addr: addr, write: write, wdata: wdata, strb: strb};
    while (!reg_ready) @(negedge clk);
    taken_edge = next_edge();
    @(negedge clk);
    reg_valid <= 1'b0;
    reg_req   <= '0;
  endtask

  task automatic reg_finish(input logic [11:0] addr, output logic [31:0] rdata, output bit slverr);
    if (rsp_valid) begin
      $error("response one edge after the request");
      errors++;
    end
    @(negedge clk);
    if (rsp_valid !== 1'b1) begin
      $error("no response at edge A + 1 for 0x%03h", addr);
      errors++;
    end
    rdata  = rsp.rdata;
    slverr = rsp.slverr;
    @(negedge clk);
    if (rsp_valid !== 1'b0) begin
      $error("response longer than one cycle");
      errors++;
    end
  endtask

  task automatic reg_access(input logic [11:0] addr, input bit write, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit slverr,
                            output longint taken_edge);
    reg_issue(addr, write, wdata, strb, taken_edge);
    reg_finish(addr, rdata, slverr);
    if (trace_fd != 0)
      $fwrite(
          trace_fd,
          "r %0d %0d %03h %08h %h %08h %0d\n",
          taken_edge,
          write,
          addr,
          wdata,
          strb,
          rdata,
          slverr
      );
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    bit slverr;
    longint taken;
    reg_access(addr, 1'b1, wdata, 4'hF, rdata, slverr, taken);
    if (slverr || rdata !== '0) begin
      $error("write 0x%03h answered slverr %0d data 0x%08h", addr, slverr, rdata);
      errors++;
    end
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] rdata);
    bit slverr;
    longint taken;
    reg_access(addr, 1'b0, '0, 4'hF, rdata, slverr, taken);
    if (slverr) begin
      $error("read 0x%03h refused", addr);
      errors++;
    end
  endtask

  task automatic check_status(input bit held, input bit capturing, input bit armed, input bit empty,
                              input int length, input string what);
    logic [31:0] status;
    reg_read(A_STATUS, status);
    if (status[0] !== held || status[1] !== capturing || status[2] !== armed ||
        status[4] !== empty || status[28:16] !== 13'(length) || status[15:5] !== '0 ||
        status[31:29] !== '0) begin
      $error("%s: status 0x%08h, expected held %0d capturing %0d armed %0d empty %0d length %0d",
             what, status, held, capturing, armed, empty, length);
      errors++;
    end
  endtask

  // A read start follows the first edge that samples the gate by two edges
  task automatic read_start_pulse(input bit capture);
    @(negedge clk);
    @(negedge clk);
    rx_start <= 1'b1;
    rx_cmd <= '0;
    rx_cmd.capture <= capture;
    @(negedge clk);
    rx_start <= 1'b0;
    rx_cmd   <= '0;
  endtask

  task automatic read_sector(input int gate_cycles, input bit capture, output longint gate_edge);
    longint first_edge;
    read_gate <= 1'b1;
    first_edge = next_edge();
    gate_edge  = first_edge;
    fork
      begin
        do @(negedge clk); while (next_edge() < first_edge + gate_cycles);
        read_gate <= 1'b0;
      end
      read_start_pulse(capture);
    join
  endtask

  function automatic void expect_capture(input longint gate_edge, input int words,
                                         ref logic [LANES*ADC_W-1:0] expected[$]);
    expected.delete();
    for (int w = 0; w < words; w++) begin
      if (!gate_history[gate_edge+w]) begin
        $error("testbench gate record wrong at word %0d", w);
      end
      expected.push_back(adc_history[gate_edge+w]);
    end
  endfunction

  // Replay of a capture, checked word for word, with busy and valid timing
  task automatic redecode(ref logic [LANES*ADC_W-1:0] expected[$], input string what);
    int length = expected.size();
    int bad = 0;
    rx_start <= 1'b1;
    rx_cmd <= '0;
    rx_cmd.replay <= 1'b1;
    @(negedge clk);
    rx_start <= 1'b0;
    rx_cmd   <= '0;
    for (int j = 0; j < length + 8; j++) begin
      bit busy_expected = j <= length + 2;
      bit valid_expected = j >= 3 && j <= length + 2;
      if (replay_busy !== busy_expected || replay_valid !== valid_expected) begin
        if (bad < 5) begin
          $error("%s: cycle %0d after the start, busy %b valid %b, expected %b %b", what, j,
                 replay_busy, replay_valid, busy_expected, valid_expected);
        end
        bad++;
      end else if (valid_expected && replay_sample !== expected[j-3]) begin
        if (bad < 5) begin
          $error("%s: word %0d is %h, captured %h", what, j - 3, replay_sample, expected[j-3]);
        end
        bad++;
      end
      @(negedge clk);
    end
    errors += bad;
  endtask

  function automatic void zero_words(int words, ref logic [LANES*ADC_W-1:0] expected[$]);
    expected.delete();
    repeat (words) expected.push_back('0);
  endfunction

  task automatic apply_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  //--------------------------------------------------------------------------
  // LMS: a channel and a small front end closed around the tap port. Every
  // edge's port values go to lms_trace.txt, and check_lms.py runs the model
  // on them afterwards.
  //--------------------------------------------------------------------------

  localparam logic [11:0] A_LMS_CTRL = 12'h808;
  localparam logic [11:0] A_LMS_STATUS = 12'h80C;
  localparam logic [11:0] A_LMS_TAP0 = 12'hA00;
  localparam logic [11:0] A_LMS_TARGET = 12'hA40;
  localparam logic [11:0] A_LMS_TARGET4 = 12'hA44;
  localparam logic [31:0] LMS_TAP_EN = 32'h1;
  localparam logic [31:0] LMS_TAP_FREEZE = 32'h2;
  localparam logic [31:0] LMS_TARGET_EN = 32'h4;
  localparam logic [31:0] LMS_SIGN_ERROR = 32'h10;
  localparam logic [31:0] LMS_CARRY = 32'h20;
  localparam int FE_TAKE_TO_ADAPT = 4;
  localparam int FE_TAKE_TO_EQ = 13;
  localparam int FE_TAP_LEAD = 3;
  localparam int CHANNEL_SPAN = 8;
  localparam int CHANNEL_SAMPLES = 48_000;
  localparam int CHANNEL_RMS = 64;

  // Decisions lag the FIR input by the best equalizer delay of this channel
  // for the default target, one sample before the centre tap
  localparam int DECISION_DELAY = TAPS / 2 - 1;

  logic [TARGET_TAPS-1:0][TARGET_W-1:0] default_target;
  int channel_symbol[CHANNEL_SAMPLES];
  int channel_input[CHANNEL_SAMPLES];
  int channel_next;

  // Front-end words by the edge that samples them
  typedef struct {
    int first_sample;
    bit first;
    bit flagged;
    bit gap;
    int record;
    longint taken;
  } fe_word_t;
  fe_word_t adapt_at[longint];
  fe_word_t eq_at[longint];
  fe_word_t decision_at[longint];
  logic [LANES-1:0][EQ_W-1:0] eq_of_word[longint];

  // Working taps of the small front end, loaded at a start and from the port
  typedef struct {
    longint at_edge;
    logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] taps;
  } tap_load_t;
  tap_load_t tap_loads[$];
  // Target that timing recovery takes at each record's start
  logic [TARGET_TAPS-1:0][TARGET_W-1:0] record_target[int];
  int records;
  int decision_history[4];

  always @(posedge clk) begin
    if (trace_fd != 0) begin
      $fwrite(trace_fd,
              "e %0d %0d %0d %0d %0d %0d %0d %02h %0d %016h %0d %018h %0d %040h %0d %010h %0d\n",
              edge_count + 1, rst_n, rx_start, rx_cmd.replay, read_gate, replay_busy, adapt_valid,
              adapt_decision, eq_valid, eq_sample, ta_flag, adapt_sample, tap_valid, tap,
              target_apply, target, eq_valid && eq_first);
      if (rx_start)
        $fwrite(trace_fd, "p %0d %040h %010h\n", edge_count + 1, profile.fir_tap, profile.target);
    end
    if (lms_on && tap_valid === 1'b1) tap_loads.push_back('{edge_count + 1, tap});
  end

  // Lorentzian transitions at PW50/T 2.5 with a little white noise, scaled
  // to an RMS near that of the AGC output
  function automatic void make_channel();
    real pulse[2*CHANNEL_SPAN+1];
    real raw[CHANNEL_SAMPLES];
    real power = 0.0;
    real scale;
    int bits[CHANNEL_SAMPLES+CHANNEL_SPAN+1];
    foreach (pulse[k]) pulse[k] = 1.0 / (1.0 + (2.0 * (k - CHANNEL_SPAN) / 2.5) ** 2);
    foreach (bits[m]) bits[m] = $urandom_range(1, 0) ? 1 : -1;
    for (int n = 0; n < CHANNEL_SAMPLES; n++) begin
      raw[n] = 0.0;
      for (int k = -CHANNEL_SPAN; k <= CHANNEL_SPAN; k++) begin
        int m = n - k + CHANNEL_SPAN;
        if (m >= 1) raw[n] += 0.5 * (bits[m] - bits[m-1]) * pulse[k+CHANNEL_SPAN];
      end
      power += raw[n] * raw[n];
      channel_symbol[n] = n >= DECISION_DELAY + CHANNEL_SPAN ? bits[n-DECISION_DELAY+CHANNEL_SPAN] : 1;
    end
    scale = CHANNEL_RMS / $sqrt(power / CHANNEL_SAMPLES);
    for (int n = 0; n < CHANNEL_SAMPLES; n++) begin
      real noise = 0.0;
      repeat (12) noise += $urandom_range(1000, 0) / 1000.0;
      channel_input[n] = int'($floor(raw[n] * scale + 2.0 * (noise - 6.0) + 0.5));
      if (channel_input[n] > 255) channel_input[n] = 255;
      if (channel_input[n] < -256) channel_input[n] = -256;
    end
    channel_next = 64;
  endfunction

  function automatic logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] taps_for(input longint taken);
    logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] taps = '0;
    foreach (tap_loads[j])
    if (tap_loads[j].at_edge <= taken + FE_TAP_LEAD) taps = tap_loads[j].taps;
    return taps;
  endfunction

  function automatic logic [LANES-1:0][EQ_W-1:0] fir_word(input fe_word_t word);
    logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] taps = taps_for(word.taken);
    logic [LANES-1:0][EQ_W-1:0] out;
    for (int i = 0; i < LANES; i++) begin
      longint sum = 0;
      for (int k = 0; k < TAPS; k++)
      sum += longint'($signed(taps[k])) * channel_input[word.first_sample+i-k];
      sum = (sum + 128) >>> 8;
      out[i] = EQ_W'(sum > 127 ? 127 : sum < -128 ? -128 : sum);
    end
    return out;
  endfunction

  // Drive the stream of the edge to come
  always @(negedge clk) begin
    automatic longint edge_next = next_edge();
    if (lms_on) begin
      adapt_sample <= '0;
      eq_valid <= 1'b0;
      eq_first <= 1'b0;
      eq_sample <= '0;
      ta_flag <= 1'b0;
      adapt_valid <= 1'b0;
      adapt_decision <= '0;
      adapt_error <= '0;
      if (adapt_at.exists(edge_next)) begin
        logic [LANES-1:0][ADC_W+1:0] word;
        for (int i = 0; i < LANES; i++)
        word[i] = (ADC_W + 2)'(channel_input[adapt_at[edge_next].first_sample+i]);
        adapt_sample <= word;
        adapt_at.delete(edge_next);
      end
      if (eq_at.exists(edge_next)) begin
        automatic logic [LANES-1:0][EQ_W-1:0] word = fir_word(eq_at[edge_next]);
        eq_of_word[eq_at[edge_next].taken] = word;
        eq_valid  <= 1'b1;
        eq_first  <= eq_at[edge_next].first;
        eq_sample <= word;
        ta_flag   <= eq_at[edge_next].flagged;
        eq_at.delete(edge_next);
      end
      if (decision_at.exists(edge_next)) begin
        automatic fe_word_t word = decision_at[edge_next];
        logic [LANES-1:0] bits;
        logic [LANES-1:0][EQ_W-1:0] error;
        for (int i = 0; i < LANES; i++) begin
          automatic int x = channel_symbol[word.first_sample+i];
          automatic logic [TARGET_TAPS-1:0][TARGET_W-1:0] target = record_target[word.record];
          automatic int ideal = $signed(target[0]) * x;
          int difference;
          for (int j = 1; j < TARGET_TAPS; j++) ideal += $signed(target[j]) * decision_history[j-1];
          difference = $signed(eq_of_word[word.taken][i]) - ideal;
          error[i] = EQ_W'(difference > 127 ? 127 : difference < -128 ? -128 : difference);
          bits[i] = x > 0;
          for (int j = 3; j > 0; j--) decision_history[j] = decision_history[j-1];
          decision_history[0] = x;
        end
        adapt_valid <= !word.flagged && !word.gap;
        adapt_decision <= bits;
        adapt_error <= error;
        eq_of_word.delete(word.taken);
        decision_at.delete(edge_next);
      end else begin
        for (int j = 0; j < 4; j++) decision_history[j] = -1;
      end
    end
  end

  // One sector of the channel: the gate, the start two edges later, and the
  // front-end words with their stream edges
  task automatic lms_sector(
      input int words, input int gap_pct, input int flag_first, input int flag_words,
      input logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] taps,
      input logic [TARGET_TAPS-1:0][TARGET_W-1:0] target, input int cut_after);
    longint gate_edge;
    @(negedge clk);
    gate_edge = next_edge();
    read_gate <= 1'b1;
    for (int w = 0; w < words; w++) begin
      fe_word_t word;
      longint   taken = gate_edge + w;
      word.first_sample = channel_next + LANES * w;
      word.first = w == 0;
      word.record = records;
      word.flagged = w >= flag_first && w < flag_first + flag_words;
      word.gap = $urandom_range(99, 0) < gap_pct;
      word.taken = taken;
      adapt_at[taken+FE_TAKE_TO_ADAPT] = word;
      eq_at[taken+FE_TAKE_TO_EQ] = word;
      decision_at[taken+FE_TAKE_TO_EQ+DECISION_LATENCY] = word;
    end
    channel_next += LANES * (words + 4);
    if (channel_next > CHANNEL_SAMPLES) $fatal(1, "channel record too short");
    @(negedge clk);
    @(negedge clk);
    profile.fir_tap <= taps;
    profile.target  <= target;
    tap_loads.push_back('{next_edge(), taps});
    // Timing recovery takes the carried target when the unit applies one
    record_target[records] = target_apply ? dut.adapt_rx_target : target;
    records++;
    rx_start <= 1'b1;
    rx_cmd   <= '0;
    @(negedge clk);
    rx_start <= 1'b0;
    while (next_edge() < gate_edge + words) begin
      if (cut_after > 0 && next_edge() == gate_edge + cut_after) begin
        apply_reset(2);
        adapt_at.delete();
        eq_at.delete();
        decision_at.delete();
        break;
      end
      @(negedge clk);
    end
    read_gate <= 1'b0;
    @(negedge clk);
  endtask

  task automatic wait_for_tap_load(input int limit);
    int waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (tap_valid !== 1'b1 && waited < limit);
    if (waited >= limit) begin
      $error("no tap load within %0d cycles", limit);
      errors++;
    end
  endtask

  task automatic lms_read_all();
    logic [31:0] value;
    for (int k = 0; k < FIR_TAPS_MAX; k++) reg_read(A_LMS_TAP0 + 12'(4 * k), value);
    reg_read(A_LMS_TARGET, value);
    reg_read(A_LMS_TARGET4, value);
    reg_read(A_LMS_CTRL, value);
    reg_read(A_LMS_STATUS, value);
  endtask

  task automatic lms_expect(input logic [11:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] value;
    reg_read(addr, value);
    if (value !== expected) begin
      $error("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, value, expected);
      errors++;
    end
  endtask

  task automatic test_lms();
    string out_dir;
    logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] unit_taps = '0;
    logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] nominal_taps = FIR_NOMINAL_TAPS[TAPS-FIR_TAPS_MIN];
    logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] other_taps;
    logic [TARGET_TAPS-1:0][TARGET_W-1:0] mis_set_target = {8'hF8, 8'hE8, 8'h00, 8'h18, 8'h10};
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "the LMS test needs +out=DIR");
    trace_fd = $fopen({out_dir, "/lms_trace.txt"}, "w");
    if (trace_fd == 0) $fatal(1, "cannot open %s/lms_trace.txt", out_dir);
    unit_taps[TAPS/2] = FIR_COEF_W'(256);
    default_target = {8'hF0, 8'hE0, 8'h00, 8'h20, 8'h10};
    make_channel();
    lms_on = 1'b1;

    // Reset values
    for (int k = 0; k < FIR_TAPS_MAX; k++)
      lms_expect(A_LMS_TAP0 + 12'(4 * k), 32'(nominal_taps[k]), "after reset");
    lms_expect(A_LMS_TARGET, 32'hE0002010, "after reset");
    lms_expect(A_LMS_TARGET4, 32'h000000F0, "after reset");
    lms_expect(A_LMS_CTRL, 32'h0, "after reset");

    // Taps from a single unit tap with the full error and 64-word windows
    reg_write(A_LMS_CTRL, LMS_TAP_EN | (3 << 8));
    lms_sector(2048, 0, 0, 0, unit_taps, default_target, 0);
    repeat (40) @(negedge clk);
    lms_read_all();

    // Taps and target carried on with the sign of the error, 8-word windows,
    // gaps in the decisions and an asperity flag
    // The target starts off its best value, (16, 24, 8, -24, -8), so that it moves
    reg_write(A_LMS_TARGET, 32'hE808_1810);
    reg_write(A_LMS_TARGET4, 32'h0000_00F8);
    reg_write(
        A_LMS_CTRL,
        LMS_TAP_EN | LMS_TARGET_EN | LMS_SIGN_ERROR | LMS_CARRY | (0 << 8) | (6 << 16) | (0 << 24));
    fork
      lms_sector(600, 15, 200, 6, unit_taps, default_target, 0);
      // Target and a tap read in the middle of the sector, against the model at their edge
      repeat (8) begin
        logic [31:0] value;
        repeat (60) @(negedge clk);
        reg_read(A_LMS_TARGET, value);
        reg_read(A_LMS_TAP0 + 12'(4 * (TAPS / 2)), value);
      end
    join
    repeat (40) @(negedge clk);
    lms_read_all();
    reg_write(A_LMS_TAP0 + 12'(4 * 3), 32'h3F0);

    // New profile values, a tap write and a freeze in the middle of the sector
    other_taps = unit_taps;
    other_taps[TAPS/2-1] = FIR_COEF_W'(-40);
    other_taps[TAPS/2+1] = FIR_COEF_W'(-40);
    reg_write(A_LMS_CTRL, LMS_TAP_EN | LMS_TARGET_EN | (2 << 8) | (1 << 16) | (4 << 24));
    fork
      lms_sector(1200, 5, 0, 0, other_taps, default_target, 0);
      begin
        repeat (300) @(negedge clk);
        wait_for_tap_load(400);
        reg_write(A_LMS_TAP0 + 12'(4 * 5), 32'h050);
        repeat (200) @(negedge clk);
        wait_for_tap_load(400);
        reg_write(A_LMS_CTRL,
                  LMS_TAP_EN | LMS_TAP_FREEZE | LMS_TARGET_EN | (2 << 8) | (1 << 16) | (4 << 24));
        repeat (200) @(negedge clk);
        lms_read_all();
      end
    join

    // The next start follows at once, with updates still in the pipeline
    reg_write(A_LMS_CTRL, LMS_TAP_EN | LMS_CARRY | (1 << 8) | (2 << 16));
    lms_sector(400, 0, 0, 0, other_taps, default_target, 0);
    repeat (40) @(negedge clk);
    lms_read_all();

    // Back-to-back records on different targets. The second gate rises two
    // cycles after the first falls, while the first record's last words are
    // still on their way, and each record's errors are on its own target.
    reg_write(A_LMS_CTRL, LMS_TAP_EN | (1 << 8) | (2 << 16));
    lms_sector(300, 0, 0, 0, unit_taps, mis_set_target, 0);
    lms_sector(300, 0, 0, 0, unit_taps, default_target, 0);
    lms_sector(300, 0, 0, 0, unit_taps, mis_set_target, 0);
    repeat (40) @(negedge clk);
    lms_read_all();

    // Taps and target written near their limits with the largest steps, so
    // that updates saturate
    for (int k = 0; k < TAPS; k++)
      reg_write(A_LMS_TAP0 + 12'(4 * k), k % 2 == 0 ? 32'h1FF : 32'h200);
    reg_write(A_LMS_TARGET, 32'h7F80_7F10);
    reg_write(A_LMS_TARGET4, 32'h0000_0080);
    reg_write(A_LMS_CTRL, LMS_TAP_EN | LMS_TARGET_EN | LMS_CARRY);
    lms_sector(200, 0, 0, 0, unit_taps, default_target, 0);
    repeat (40) @(negedge clk);
    lms_read_all();

    // A reset in the middle of a sector puts every LMS register back, and a
    // read right after it ends sees that
    lms_sector(300, 0, 0, 0, unit_taps, default_target, 150);
    lms_expect(A_LMS_CTRL, 32'h0, "just after a reset in a sector");
    for (int k = 0; k < FIR_TAPS_MAX; k++)
      lms_expect(A_LMS_TAP0 + 12'(4 * k), 32'(nominal_taps[k]), "after a reset in a sector");
    lms_expect(A_LMS_TARGET, 32'hE0002010, "after a reset in a sector");
    lms_expect(A_LMS_TARGET4, 32'h000000F0, "after a reset in a sector");
    lms_expect(A_LMS_CTRL, 32'h0, "after a reset in a sector");
    if (target_apply !== 1'b0) begin
      $error("target still applied after a reset");
      errors++;
    end
    repeat (10) @(negedge clk);
    $fclose(trace_fd);
    trace_fd = 0;
    lms_on   = 1'b0;
  endtask

  //--------------------------------------------------------------------------
  // LLR histogram: the testbench keeps every beat taken and every mode change
  // and clear, and replays them for the value a read must return
  //--------------------------------------------------------------------------

  localparam logic [11:0] A_LLR_CFG = 12'h810;
  localparam logic [11:0] A_LLR_HIST0 = 12'hB00;
  localparam logic [31:0] CTRL_LLR_CLEAR = 32'h20;
  localparam int LLR_BINS = 64;
  localparam int LLR_LAST_BIN = (1 << (LLR_W - 1)) - 1;
  localparam int LLR_SECTOR_BEATS = 2357;
  localparam int HIST_LATENCY = 3;

  typedef struct {
    longint at_edge;
    logic [2*LANES-1:0][LLR_W-1:0] llr;
  } llr_beat_t;
  typedef struct {
    longint at_edge;
    bit clear;
    bit accumulate;
  } llr_event_t;
  llr_beat_t llr_beats[$];
  llr_event_t llr_events[$];
  bit llr_traffic;
  int llr_valid_pct = 60;
  int llr_ready_pct = 70;
  int llr_favourite = -1;

  always @(posedge clk) begin
    if (rst_n && llr_valid === 1'b1 && llr_ready === 1'b1)
      llr_beats.push_back('{edge_count + 1, llr});
  end

  // Valid and data hold until the beat is taken
  always @(negedge clk) begin
    if (!llr_traffic) begin
      llr_valid <= 1'b0;
      llr_ready <= 1'b0;
    end else begin
      llr_ready <= $urandom_range(99, 0) < llr_ready_pct;
      if (!(llr_valid && !llr_ready)) begin
        logic [2*LANES-1:0][LLR_W-1:0] beat;
        for (int i = 0; i < 2 * LANES; i++) begin
          if (llr_favourite >= 0 && $urandom_range(9, 0) != 0)
            beat[i] = LLR_W'($urandom_range(1, 0) ? llr_favourite : -llr_favourite);
          else beat[i] = LLR_W'($urandom);
        end
        llr_valid <= $urandom_range(99, 0) < llr_valid_pct;
        llr <= beat;
      end
    end
  end

  // Register value of a bin as it stood before edge read_edge + 1
  function automatic longint unsigned llr_expected(input int bin, input longint read_edge);
    longint unsigned live[LLR_BINS];
    longint unsigned snapshot[LLR_BINS];
    int count = 0;
    bit accumulate = 1'b0;
    int next_event = 0;
    foreach (live[b]) begin
      live[b] = 0;
      snapshot[b] = 0;
    end
    foreach (llr_beats[n]) begin
      if (llr_beats[n].at_edge + HIST_LATENCY > read_edge) break;
      while (next_event < llr_events.size() && llr_events[next_event].at_edge <= llr_beats[n].at_edge) begin
        if (llr_events[next_event].clear) begin
          foreach (live[b]) begin
            live[b] = 0;
            snapshot[b] = 0;
          end
        end else begin
          accumulate = llr_events[next_event].accumulate;
        end
        next_event++;
      end
      foreach (llr_beats[n].llr[i]) begin
        int value = $signed(llr_beats[n].llr[i]);
        int magnitude = value < 0 ? -value : value;
        int target_bin = magnitude > LLR_LAST_BIN ? LLR_LAST_BIN : magnitude;
        if (live[target_bin] < 64'hFFFF_FFFF) live[target_bin]++;
      end
      count = (count + 1) % LLR_SECTOR_BEATS;
      if (count == 0 && !accumulate) begin
        foreach (live[b]) begin
          snapshot[b] = live[b] > 64'hFFFF ? 64'hFFFF : live[b];
          live[b] = 0;
        end
      end
    end
    while (next_event < llr_events.size() && llr_events[next_event].at_edge <= read_edge) begin
      if (llr_events[next_event].clear) begin
        foreach (live[b]) begin
          live[b] = 0;
          snapshot[b] = 0;
        end
      end else begin
        accumulate = llr_events[next_event].accumulate;
      end
      next_event++;
    end
    return accumulate ? live[bin] : snapshot[bin];
  endfunction

  task automatic llr_check_bin(input int bin, input string what);
    logic [31:0] rdata;
    bit slverr;
    longint taken;
    longint unsigned expected;
    reg_access(A_LLR_HIST0 + 12'(4 * bin), 1'b0, '0, 4'hF, rdata, slverr, taken);
    expected = llr_expected(bin, taken);
    if (slverr || rdata !== 32'(expected)) begin
      $error("%s: LLR_HIST%0d reads 0x%08h (slverr %0d), expected 0x%08h", what, bin, rdata,
             slverr, 32'(expected));
      errors++;
    end
  endtask

  task automatic llr_check_all(input string what);
    for (int bin = 0; bin < LLR_BINS; bin++) llr_check_bin(bin, what);
  endtask

  // Traffic stops and the pipeline drains, so a mode change or a clear
  // never meets a counted beat
  task automatic llr_pause();
    llr_traffic = 1'b0;
    repeat (HIST_LATENCY + 3) @(negedge clk);
  endtask

  task automatic llr_set_mode(input bit accumulate);
    longint taken;
    logic [31:0] rdata;
    bit slverr;
    reg_access(A_LLR_CFG, 1'b1, 32'(accumulate), 4'hF, rdata, slverr, taken);
    llr_events.push_back('{taken + 1, 1'b0, accumulate});
  endtask

  task automatic llr_clear();
    longint taken;
    logic [31:0] rdata;
    bit slverr;
    reg_access(A_CTRL, 1'b1, CTRL_LLR_CLEAR, 4'hF, rdata, slverr, taken);
    llr_events.push_back('{taken + 1, 1'b1, 1'b0});
  endtask

  task automatic llr_run(input int beats, input int reads, input string what);
    int target_count = llr_beats.size() + beats;
    llr_traffic = 1'b1;
    while (llr_beats.size() < target_count) begin
      if (reads > 0 && $urandom_range(99, 0) < 5) begin
        llr_check_bin($urandom_range(
                      LLR_LAST_BIN + 1 < LLR_BINS ? LLR_LAST_BIN + 1 : LLR_BINS - 1, 0), what);
        reads--;
      end else begin
        @(negedge clk);
      end
    end
    llr_pause();
  endtask

  task automatic test_llr();
    logic [31:0] value;
    llr_check_all("after reset");
    reg_read(A_LLR_CFG, value);
    if (value !== '0) begin
      $error("LLR_HIST_CFG reads 0x%08h after reset", value);
      errors++;
    end

    // Sector mode over two and a half sectors, read in traffic
    llr_run(LLR_SECTOR_BEATS * 5 / 2, 40, "sector mode");
    llr_check_all("after two sectors");

    // A clear leaves the sector count alone
    llr_clear();
    llr_check_all("after a clear");
    llr_run(LLR_SECTOR_BEATS, 20, "sector after a clear");
    llr_check_all("first sector after a clear");

    // Accumulated counts beyond 16 bits, then back to sector mode, where the
    // first snapshot saturates
    llr_set_mode(1'b1);
    llr_favourite = 7;
    llr_run(LLR_SECTOR_BEATS * 2, 20, "accumulated");
    llr_check_all("accumulated");
    llr_set_mode(1'b0);
    llr_favourite = -1;
    llr_run(LLR_SECTOR_BEATS, 10, "sector mode again");
    llr_check_all("first snapshot after accumulating");

    // A reset in traffic clears the counts and restarts the sector count
    llr_traffic = 1'b1;
    repeat (500) @(negedge clk);
    apply_reset(2);
    llr_beats.delete();
    llr_events.delete();
    llr_pause();
    llr_check_all("after a reset in traffic");
    llr_run(LLR_SECTOR_BEATS - 1, 5, "one beat short of a sector after the reset");
    llr_check_all("one beat short of a sector after the reset");
    llr_run(1, 0, "a sector after the reset");
    llr_check_all("a sector after the reset");
  endtask

  // Capture and replay
  task automatic test_capture();
    logic [LANES*ADC_W-1:0] expected[$];
    logic [LANES*ADC_W-1:0] kept[$];
    longint gate_edge;
    longint replay_edge;
    longint control_edge;
    logic [31:0] status;

    check_status(0, 0, 0, 0, 0, "after reset");

    // No capture: 4,736 zero words
    zero_words(DEPTH, expected);
    redecode(expected, "replay without capture");
    check_status(0, 0, 0, 1, 0, "after empty replay");

    // Plain capture and replay
    read_sector(4000, 1'b1, gate_edge);
    repeat (5) @(negedge clk);
    expect_capture(gate_edge, 4000, expected);
    check_status(1, 0, 0, 1, 4000, "after 4,000-word capture");
    redecode(expected, "4,000-word replay");
    check_status(1, 0, 0, 0, 4000, "after 4,000-word replay");
    kept = expected;

    // A READ without the flag keeps the capture, which replays again
    read_sector(200, 1'b0, gate_edge);
    repeat (5) @(negedge clk);
    check_status(1, 0, 0, 0, 4000, "after uncaptured read");
    redecode(kept, "second replay");

    // Armed capture, cut at the buffer size
    reg_write(A_CTRL, CTRL_ARM);
    check_status(1, 0, 1, 0, 4000, "armed");
    read_sector(4800, 1'b0, gate_edge);
    repeat (5) @(negedge clk);
    expect_capture(gate_edge, DEPTH, expected);
    check_status(1, 0, 0, 0, DEPTH, "after long capture");
    redecode(expected, "full replay");

    // Arm used up by a READ
    read_sector(30, 1'b0, gate_edge);
    repeat (5) @(negedge clk);
    check_status(1, 0, 0, 0, DEPTH, "arm used up");

    // One-cycle gate
    read_sector(1, 1'b1, gate_edge);
    repeat (5) @(negedge clk);
    expect_capture(gate_edge, 1, expected);
    check_status(1, 0, 0, 0, 1, "after one-word capture");
    redecode(expected, "one-word replay");

    // Status while capturing, then clear
    read_gate <= 1'b1;
    gate_edge = next_edge();
    read_start_pulse(1'b1);
    reg_read(A_STATUS, status);
    if (status[1:0] !== 2'b10 || status[28:16] == '0) begin
      $error("status while capturing 0x%08h", status);
      errors++;
    end
    while (next_edge() < gate_edge + 1000) @(negedge clk);
    read_gate <= 1'b0;
    repeat (5) @(negedge clk);
    check_status(1, 0, 0, 0, 1000, "after 1,000-word capture");
    reg_write(A_CTRL, CTRL_CLEAR | CTRL_ARM);
    check_status(0, 0, 1, 0, 0, "after clear with arm");
    reg_write(A_CTRL, CTRL_CLEAR);
    check_status(0, 0, 0, 0, 0, "after clear");
    zero_words(DEPTH, expected);
    redecode(expected, "replay after clear");

    // A clear during a replay lets it finish
    read_sector(300, 1'b1, gate_edge);
    repeat (5) @(negedge clk);
    expect_capture(gate_edge, 300, expected);
    fork
      redecode(expected, "replay with clear");
      begin
        repeat (20) @(negedge clk);
        reg_write(A_CTRL, CTRL_CLEAR);
      end
    join
    check_status(0, 0, 0, 0, 0, "after clear in replay");

    // A replay start ends a capture in progress
    read_gate <= 1'b1;
    gate_edge = next_edge();
    read_start_pulse(1'b1);
    repeat (700) @(negedge clk);
    replay_edge = next_edge();
    expect_capture(gate_edge, int'(replay_edge - gate_edge - 2), expected);
    redecode(expected, "replay that ends a capture");
    read_gate <= 1'b0;
    check_status(1, 0, 0, 0, expected.size(), "after replay that ended a capture");

    // Control writes that land on the start edge
    fork
      read_sector(100, 1'b1, gate_edge);
      begin
        longint taken;
        logic [31:0] rdata;
        bit slverr;
        @(negedge clk);
        reg_issue(A_CTRL, 1'b1, CTRL_CLEAR, 4'hF, taken);
        control_edge = taken + 1;
        reg_finish(A_CTRL, rdata, slverr);
      end
    join
    if (control_edge != gate_edge + 2) begin
      $error("clear landed at edge %0d, start at %0d", control_edge, gate_edge + 2);
      errors++;
    end
    repeat (5) @(negedge clk);
    check_status(0, 0, 0, 0, 0, "after clear on the start edge");
    fork
      read_sector(100, 1'b0, gate_edge);
      begin
        longint taken;
        logic [31:0] rdata;
        bit slverr;
        @(negedge clk);
        reg_issue(A_CTRL, 1'b1, CTRL_ARM, 4'hF, taken);
        control_edge = taken + 1;
        reg_finish(A_CTRL, rdata, slverr);
      end
    join
    if (control_edge != gate_edge + 2) begin
      $error("arm landed at edge %0d, start at %0d", control_edge, gate_edge + 2);
      errors++;
    end
    repeat (5) @(negedge clk);
    check_status(0, 0, 1, 0, 0, "after arm on the start edge");
    read_sector(80, 1'b0, gate_edge);
    repeat (5) @(negedge clk);
    expect_capture(gate_edge, 80, expected);
    check_status(1, 0, 0, 0, 80, "after the late arm");
    redecode(expected, "replay of the late arm");

    // Reset in the middle of a capture
    read_gate <= 1'b1;
    read_start_pulse(1'b1);
    repeat (1500) @(negedge clk);
    apply_reset(3);
    read_gate <= 1'b0;
    check_status(0, 0, 0, 0, 0, "after reset in capture");
    zero_words(DEPTH, expected);
    redecode(expected, "replay after reset in capture");

    // Reset in the middle of a replay
    read_sector(2000, 1'b1, gate_edge);
    repeat (5) @(negedge clk);
    rx_start <= 1'b1;
    rx_cmd <= '0;
    rx_cmd.replay <= 1'b1;
    @(negedge clk);
    rx_start <= 1'b0;
    rx_cmd   <= '0;
    repeat (500) @(negedge clk);
    rst_n <= 1'b0;
    @(negedge clk);
    if (replay_valid !== 1'b0 || replay_busy !== 1'b0) begin
      $error("replay outputs active in reset");
      errors++;
    end
    @(negedge clk);
    rst_n <= 1'b1;
    check_status(0, 0, 0, 0, 0, "after reset in replay");

    // Capture again right after a reset
    read_sector(64, 1'b1, gate_edge);
    repeat (5) @(negedge clk);
    expect_capture(gate_edge, 64, expected);
    redecode(expected, "replay after reset");
  endtask

  // Error histogram model
  longint model_bins[BINS];
  longint snapshot[8][BINS];
  longint clear_edge = -1;
  bit traffic_on = 0;

  function automatic int bin_of(logic [EQ_W-1:0] error);
    int value = int'($signed(error));
    int magnitude = value < 0 ? -value : value;
    return magnitude >= 60 ? 15 : magnitude / 4;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (model_bins[b]) model_bins[b] = 0;
    end else if (edge_count + 1 == clear_edge) begin
      foreach (model_bins[b]) model_bins[b] = 0;
    end else if (adapt_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        automatic int b = bin_of(adapt_error[lane]);
        if (model_bins[b] < 64'hFFFF_FFFF) model_bins[b]++;
      end
    end
    foreach (model_bins[b]) snapshot[(edge_count+1)%8][b] = model_bins[b];
  end

  function automatic logic [EQ_W-1:0] random_error();
    logic [EQ_W-1:0] edges[$] = '{
        8'h80,
        8'h7F,
        8'h81,
        8'h00,
        8'h03,
        8'h04,
        8'hFD,
        8'hFC,
        8'h3B,
        8'h3C,
        8'hC5,
        8'hC4,
        8'h3F,
        8'h40,
        8'hC0,
        8'hC1,
        8'h37,
        8'h38,
        8'hFF,
        8'h01
    };
    case ($urandom_range(
        2
    ))
      0: return edges[$urandom_range(edges.size()-1)];
      1: return 8'($urandom);
      default: return 8'($signed($urandom_range(40)) - 20);
    endcase
  endfunction

  always @(negedge clk) begin
    if (traffic_on) begin
      adapt_valid <= $urandom_range(99) < 70;
      for (int lane = 0; lane < LANES; lane++) adapt_error[lane] <= random_error();
      adapt_decision <= 8'($urandom);
      eq_valid <= 1'($urandom);
      eq_sample <= {$urandom, $urandom};
    end else begin
      adapt_valid <= 1'b0;
      adapt_error <= {$urandom, $urandom};
    end
  end

  task automatic check_bins(input string what);
    logic [31:0] value;
    repeat (6) @(negedge clk);
    for (int b = 0; b < BINS; b++) begin
      reg_read(A_HIST0 + 12'(4 * b), value);
      if (longint'(value) != model_bins[b]) begin
        $error("%s: bin %0d reads %0d, expected %0d", what, b, value, model_bins[b]);
        errors++;
      end
    end
  endtask

  task automatic expect_slverr(input logic [11:0] addr, input bit write);
    logic [31:0] rdata;
    bit slverr;
    longint taken;
    reg_access(addr, write, 32'hFFFF_FFFF, 4'hF, rdata, slverr, taken);
    if (!slverr) begin
      $error("0x%03h %s answered without slverr", addr, write ? "write" : "read");
      errors++;
    end
  endtask

  task automatic test_hist();
    logic [31:0] value;
    logic [31:0] rdata;
    bit slverr;
    longint taken;
    int mid_reads = 0;
    int nonzero = 0;

    // Errors only come with valid equalized words
    eq_valid = 1'b1;

    // Register map
    reg_read(A_CTRL, value);
    if (value !== '0) begin
      $error("ADAPT_CTRL reads 0x%08h", value);
      errors++;
    end
    check_status(0, 0, 0, 0, 0, "after reset");
    check_bins("after reset");
    expect_slverr(12'h814, 1'b0);
    expect_slverr(12'h814, 1'b1);
    expect_slverr(12'h8FC, 1'b0);
    expect_slverr(12'h940, 1'b0);
    expect_slverr(12'hA48, 1'b1);
    expect_slverr(12'hAFC, 1'b0);
    expect_slverr(12'hC00, 1'b1);
    expect_slverr(12'hFFC, 1'b0);
    expect_slverr(12'h801, 1'b1);
    expect_slverr(12'h902, 1'b0);
    expect_slverr(12'h906, 1'b0);
    expect_slverr(12'hA02, 1'b1);
    expect_slverr(12'hB01, 1'b0);
    for (int n = 0; n < 20; n++) begin
      logic [11:0] addr = 12'h800 | 12'($urandom_range(12'h7FF));
      bit mapped = addr[1:0] == 2'b00 && (addr <= 12'h810 ||
          (addr >= A_HIST0 && addr < A_HIST0 + 12'h40) || (addr >= 12'hA00 && addr <= 12'hA44) ||
          (addr >= 12'hB00 && addr <= 12'hBFC));
      if (!mapped) expect_slverr(addr, 1'($urandom));
    end

    // Read-only writes and a masked control write are ignored
    reg_access(A_STATUS, 1'b1, 32'hFFFF_FFFF, 4'hF, rdata, slverr, taken);
    if (slverr || rdata !== '0) begin
      $error("write to ADAPT_STATUS answered slverr %0d data 0x%08h", slverr, rdata);
      errors++;
    end
    reg_access(A_HIST0 + 12'h14, 1'b1, 32'h1234_5678, 4'hF, rdata, slverr, taken);
    if (slverr || rdata !== '0) begin
      $error("write to ERR_HIST5 answered slverr %0d data 0x%08h", slverr, rdata);
      errors++;
    end
    reg_access(A_CTRL, 1'b1, CTRL_ARM, 4'hE, rdata, slverr, taken);
    check_status(0, 0, 0, 0, 0, "after masked arm");
    check_bins("after read-only writes");

    // Random traffic with reads in the middle, each exact for its edge
    traffic_on = 1;
    repeat (3000) @(negedge clk);
    for (int n = 0; n < 40; n++) begin
      int b = $urandom_range(BINS - 1);
      reg_access(A_HIST0 + 12'(4 * b), 1'b0, '0, 4'hF, rdata, slverr, taken);
      if (longint'(rdata) != snapshot[(taken-3)%8][b]) begin
        $error("bin %0d read in traffic at edge %0d: %0d, expected %0d", b, taken, rdata,
               snapshot[(taken-3)%8][b]);
        errors++;
      end
      mid_reads++;
      repeat ($urandom_range(30)) @(negedge clk);
    end
    traffic_on = 0;
    check_bins("after traffic");
    foreach (model_bins[b]) if (model_bins[b] != 0) nonzero++;
    if (nonzero != BINS) begin
      $error("traffic left %0d bins empty", BINS - nonzero);
      errors++;
    end
    for (int b = 0; b < BINS; b++) begin
      reg_access(A_HIST0 + 12'(4 * b), 1'b1, 32'h0, 4'hF, rdata, slverr, taken);
      if (slverr || rdata !== '0) begin
        $error("write to ERR_HIST%0d answered slverr %0d data 0x%08h", b, slverr, rdata);
        errors++;
      end
    end
    check_bins("after writes to the counters");

    // Clears in the middle of traffic, each checked on its own
    for (int n = 0; n < 8; n++) begin
      traffic_on = 1;
      repeat ($urandom_range(100, 300)) @(negedge clk);
      reg_issue(A_CTRL, 1'b1, CTRL_HIST_CLEAR, 4'hF, taken);
      clear_edge = taken + 1;
      reg_finish(A_CTRL, rdata, slverr);
      repeat ($urandom_range(1, 50)) @(negedge clk);
      traffic_on = 0;
      check_bins("after a clear in traffic");
    end

    // Saturation from a preset counter
    reg_write(A_CTRL, CTRL_HIST_CLEAR);
    repeat (4) @(negedge clk);
    force dut.u_hist.u_bin_count.count_q = {{(BINS - 6) {32'h0}}, 32'hFFFF_FFF0, {5{32'h0}}};
    @(negedge clk);
    release dut.u_hist.u_bin_count.count_q;
    foreach (model_bins[b]) model_bins[b] = 0;
    model_bins[5] = 64'hFFFF_FFF0;
    traffic_on = 1;
    repeat (2000) @(negedge clk);
    traffic_on = 0;
    check_bins("after saturation");
    reg_read(A_HIST0 + 12'h14, value);
    if (value !== 32'hFFFF_FFFF) begin
      $error("bin 5 did not saturate: 0x%08h", value);
      errors++;
    end

    // Reset in the middle of traffic
    traffic_on = 1;
    repeat (300) @(negedge clk);
    apply_reset(2);
    repeat (300) @(negedge clk);
    traffic_on = 0;
    check_bins("after reset in traffic");
    $display("histogram: %0d reads in traffic checked", mid_reads);
  endtask

  initial begin
    string test;
    rst_n = 1'b0;
    reg_valid = 1'b0;
    reg_req = '0;
    read_gate = 1'b0;
    rx_start = 1'b0;
    rx_cmd = '0;
    adapt_valid = 1'b0;
    adapt_error = '0;
    adapt_decision = '0;
    eq_valid = 1'b0;
    eq_first = 1'b0;
    eq_sample = '0;
    adc_sample = '0;
    adapt_sample = '0;
    ta_flag = 1'b0;
    profile = '0;
    llr_valid = 1'b0;
    llr_ready = 1'b0;
    llr = '0;
    if (!$value$plusargs("test=%s", test)) test = "capture";
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    case (test)
      "capture": test_capture();
      "hist": test_hist();
      "lms": test_lms();
      "llr": test_llr();
      default: begin
        $error("unknown test %s", test);
        errors++;
      end
    endcase
    repeat (5) @(negedge clk);
    if (errors == 0) $display("PASS");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule
