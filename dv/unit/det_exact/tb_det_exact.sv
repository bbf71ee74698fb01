// Detector bank against the bit-exact model, sample by sample, with throughput and lag
module tb_det_exact
  import kr_pkg::*;
#(
    parameter int unsigned LLR_W     = 6,
    parameter int unsigned DET_CORES = 10,
    parameter int unsigned IO_LANES  = 2 * LANES
);

  localparam int unsigned BEAT = IO_LANES;
  localparam int unsigned BEAT_WORDS = BEAT / LANES;
  localparam int unsigned RECORD_BEATS = (RECORD_BITS + BEAT - 1) / BEAT;
  localparam int unsigned SEGMENT_BITS = 256;
  localparam int unsigned SEGMENTS = (RECORD_BITS + SEGMENT_BITS - 1) / SEGMENT_BITS;
  localparam int unsigned LAST_SEGMENT_BITS = RECORD_BITS - (SEGMENTS - 1) * SEGMENT_BITS;
  localparam int unsigned LAST_SEGMENT_BEATS = (LAST_SEGMENT_BITS + BEAT - 1) / BEAT;
  localparam int LMAX = 2 ** (LLR_W - 1) - 1;

  // Case files, in the order of det_case.py, in rows of 16 samples whatever
  // the width of the ports
  localparam int unsigned CASES = 2;
  localparam int unsigned ROW = 16;
  localparam int unsigned RECORD_ROWS = RECORD_BITS / ROW;
  localparam int unsigned CASE_ROWS = CASES * RECORD_ROWS;
  localparam int unsigned APRIORI_BITS = 5;
  localparam int unsigned EXPECT_BITS = 8;
  localparam int unsigned CFG_WORDS = 7;
  localparam int unsigned CFG_TARGET = 0;
  localparam int unsigned CFG_SCALE = 1;
  localparam int unsigned CFG_ERASURES = 2;
  localparam int unsigned CFG_PATCH5 = 3;
  localparam int unsigned CFG_PATCH6 = 4;
  localparam int unsigned CFG_APRIORI = 5;
  localparam int unsigned CFG_FLOAT_PER_WIDTH = 6;
  localparam int unsigned LIST_MAX = 4096;
  localparam int unsigned PATCH_KEY_STRIDE = 65536;

  // Figures from the detector specification. The lag is given there as about
  // 300 and about 320 cycles, so we accept 10% over the larger one.
  localparam int unsigned CORE_CYCLES = 288;
  localparam real CORE_CYCLES_LIMIT = 288.0 * 1.01;
  localparam int unsigned LAG_LIMIT = 352;
  localparam int unsigned CORES_AT_MEDIA_RATE = 9;

  // Pass length bound of the detector specification: the last full segment
  // of the record sits on core position PASS_POSITION behind PASS_ROUNDS
  // earlier segments of its core
  localparam int unsigned PASS_POSITION = (SEGMENTS - 2) % DET_CORES;
  localparam int unsigned PASS_ROUNDS = (SEGMENTS - 2) / DET_CORES;
  localparam int unsigned PASS_FIXED = 338 + LAST_SEGMENT_BEATS;
  localparam int unsigned PASS_LIMIT = (SEGMENT_BITS * PASS_POSITION + BEAT - 1) / BEAT +
      CORE_CYCLES * PASS_ROUNDS + PASS_FIXED;

  // Records back to back: the cores share the segments of a stream evenly,
  // so a record takes SEGMENTS * 288 / DET_CORES cycles once they are busy.
  // The figure is measured over STREAM_SECTORS - 1 records.
  localparam int unsigned STREAM_SECTORS = 5;
  localparam real STREAM_CYCLES = real'(SEGMENTS * CORE_CYCLES) / DET_CORES;
  localparam real STREAM_LIMIT = STREAM_CYCLES * 1.01;

  // Run limits
  localparam int unsigned STALL_CYCLES = 20000;
  localparam int unsigned QUIET_CYCLES = 2000;
  localparam int unsigned MAX_SECTORS = 32;
  localparam int unsigned REPORT_LIMIT = 20;

  typedef enum int {
    SEND_RANDOM,
    SEND_FULL,
    SEND_MEDIA
  } send_mode_e;

  logic clk = 1'b0;
  logic rst_n;
  logic start;
  logic [TARGET_TAPS-1:0][TARGET_W-1:0] target;
  logic [7:0] llr_scale;
  logic in_valid;
  logic in_ready;
  logic [BEAT-1:0][EQ_W-1:0] in_sample;
  logic [BEAT-1:0] in_erasure;
  logic [BEAT-1:0][LLR_W-1:0] in_apriori;
  logic out_valid;
  logic out_ready;
  logic [BEAT-1:0][LLR_W-1:0] out_llr;
  logic [BEAT-1:0] out_hard;

  initial begin
    forever #1 clk = ~clk;
  end

  kr_det #(
      .LLR_W    (LLR_W),
      .DET_CORES(DET_CORES),
      .IO_LANES (IO_LANES)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .target    (target),
      .llr_scale (llr_scale),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in_sample (in_sample),
      .in_erasure(in_erasure),
      .in_apriori(in_apriori),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_llr   (out_llr),
      .out_hard  (out_hard)
  );

  // Case data
  string case_names[CASES] = '{"awgn", "apriori"};
  string case_dir;
  logic [63:0] cfg_mem[CASES*CFG_WORDS];
  logic [ROW-1:0][EQ_W-1:0] sample_mem[CASE_ROWS];
  logic [ROW*APRIORI_BITS-1:0] apriori_mem[CASE_ROWS];
  logic [ROW-1:0][EXPECT_BITS-1:0] expect_mem[CASE_ROWS];
  logic [ROW-1:0] float_mem[CASE_ROWS];
  logic [ROW-1:0] erasure_mem[CASE_ROWS];
  logic [EXPECT_BITS-1:0] patch_map[int];
  logic [15:0] erasure_list[LIST_MAX];
  logic [23:0] patch_list[LIST_MAX];

  // Run state
  longint unsigned cycle;
  int valid_pct;
  int ready_pct;
  int gap_pct;
  int gap_cycles;
  bit ready_always;
  bit monitor_on;
  int sector_case[MAX_SECTORS];
  int unsigned sectors_sent;
  longint unsigned in_cycle[MAX_SECTORS];
  longint unsigned first_in_cycle[MAX_SECTORS];
  longint unsigned out_cycle[MAX_SECTORS];
  longint unsigned mark_cycle[MAX_SECTORS][2];
  int mark_beat[2];
  int unsigned out_beats;
  int unsigned compared;
  int unsigned llr_mismatches;
  int unsigned hard_mismatches;
  int unsigned float_agree;
  int unsigned case_compared[CASES];
  int unsigned case_mismatches[CASES];
  int unsigned case_float_agree[CASES];
  int unsigned protocol_errors;
  int unsigned held_cycles;
  int unsigned idle_cycles;
  int unsigned reports;

  always @(posedge clk) cycle <= cycle + 1;

  // Case loading. Case and sector numbers are int, and only their low bits
  // index the arrays.
  // verilator lint_off UNUSEDSIGNAL
  function automatic string case_file(int case_id, string suffix);
    return $sformatf("%s/%s_%s.hex", case_dir, case_names[case_id], suffix);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic void need_file(string name);
    int fd;
    fd = $fopen(name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    $fclose(fd);
  endfunction

  task automatic load_case(int case_id);
    int unsigned first;
    int unsigned last;
    int unsigned count;
    int unsigned index;
    string name;
    first = case_id * RECORD_ROWS;
    last  = first + RECORD_ROWS - 1;

    name  = case_file(case_id, "cfg");
    need_file(name);
    $readmemh(name, cfg_mem, case_id * CFG_WORDS, case_id * CFG_WORDS + CFG_WORDS - 1);

    name = case_file(case_id, "sample");
    need_file(name);
    $readmemh(name, sample_mem, first, last);
    name = case_file(case_id, "expect");
    need_file(name);
    $readmemh(name, expect_mem, first, last);

    if (cfg_mem[case_id*CFG_WORDS+CFG_FLOAT_PER_WIDTH] != 0) begin
      name = case_file(case_id, $sformatf("float%0d", LLR_W));
    end else begin
      name = case_file(case_id, "float");
    end
    need_file(name);
    $readmemh(name, float_mem, first, last);

    for (int unsigned row = first; row <= last; row++) begin
      apriori_mem[row] = '0;
      erasure_mem[row] = '0;
    end
    if (cfg_mem[case_id*CFG_WORDS+CFG_APRIORI] != 0) begin
      name = case_file(case_id, "apriori");
      need_file(name);
      $readmemh(name, apriori_mem, first, last);
    end

    count = int'(cfg_mem[case_id*CFG_WORDS+CFG_ERASURES]);
    if (count > LIST_MAX) $fatal(1, "%s: too many erasures", case_names[case_id]);
    if (count > 0) begin
      name = case_file(case_id, "erasure");
      need_file(name);
      $readmemh(name, erasure_list, 0, count - 1);
      for (int unsigned i = 0; i < count; i++) begin
        index = int'(erasure_list[i]);
        if (index >= RECORD_BITS) $fatal(1, "%s: bad erasure index", name);
        erasure_mem[first+index/ROW][index%ROW] = 1'b1;
      end
    end

    // Outputs that differ from the widest ones clipped
    count = 0;
    if (LLR_W == 5) count = int'(cfg_mem[case_id*CFG_WORDS+CFG_PATCH5]);
    if (LLR_W == 6) count = int'(cfg_mem[case_id*CFG_WORDS+CFG_PATCH6]);
    if (count > LIST_MAX) $fatal(1, "%s: too many patches", case_names[case_id]);
    if (count > 0) begin
      name = case_file(case_id, $sformatf("patch%0d", LLR_W));
      need_file(name);
      $readmemh(name, patch_list, 0, count - 1);
      for (int unsigned i = 0; i < count; i++) begin
        patch_map[case_id*PATCH_KEY_STRIDE+int'(patch_list[i][23:8])] = patch_list[i][7:0];
      end
    end

    if ($isunknown({sample_mem[last], expect_mem[last], float_mem[last], apriori_mem[last]})) begin
      $fatal(1, "%s: a case file is short", case_names[case_id]);
    end
  endtask

  // Port values of one record bit. A-priori -16 as stored is the most
  // negative code of the width.
  function automatic logic [EQ_W-1:0] case_sample(int case_id, int unsigned index);
    return sample_mem[case_id*RECORD_ROWS+index/ROW][index%ROW];
  endfunction

  function automatic logic case_erasure(int case_id, int unsigned index);
    return erasure_mem[case_id*RECORD_ROWS+index/ROW][index%ROW];
  endfunction

  function automatic logic case_float_hard(int case_id, int unsigned index);
    return float_mem[case_id*RECORD_ROWS+index/ROW][index%ROW];
  endfunction

  function automatic logic [LLR_W-1:0] case_apriori(int case_id, int unsigned index);
    logic signed [APRIORI_BITS-1:0] value;
    value = apriori_mem[case_id*RECORD_ROWS+index/ROW][(index%ROW)*APRIORI_BITS+:APRIORI_BITS];
    if (value == -(2 ** (APRIORI_BITS - 1))) return {1'b1, {(LLR_W - 1) {1'b0}}};
    return LLR_W'(value);
  endfunction

  function automatic logic [EXPECT_BITS-1:0] expected_output(int case_id, int unsigned index);
    int key;
    key = case_id * PATCH_KEY_STRIDE + int'(index);
    if (patch_map.exists(key)) return patch_map[key];
    return expect_mem[case_id*RECORD_ROWS+index/ROW][index%ROW];
  endfunction

  // Two generators, one for each process, so that a seed gives the same
  // stimulus in every simulator
  int unsigned drive_state;
  int unsigned ready_state;

  function automatic int unsigned xorshift(int unsigned state);
    int unsigned next;
    next = state ^ (state << 13);
    next = next ^ (next >> 17);
    return next ^ (next << 5);
  endfunction

  function automatic int unsigned drive_random();
    drive_state = xorshift(drive_state);
    return drive_state;
  endfunction

  function automatic int unsigned ready_random();
    ready_state = xorshift(ready_state);
    return ready_state;
  endfunction

  // Driver. Inputs change on the falling edge, and a beat counts as taken
  // when in_fire, sampled on the rising edge, says so.
  logic in_fire;

  always @(posedge clk) in_fire <= in_valid && in_ready;

  // Every random word is drawn in a statement of its own, so that no
  // simulator can skip a draw whose bits are cut off. The words are wider
  // than the fields they fill.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [127:0] random_bits();
    logic [127:0] bits;
    for (int word = 0; word < 4; word++) bits[word*32+:32] = drive_random();
    return bits;
  endfunction

  function automatic logic [255:0] random_wide();
    logic [255:0] bits;
    bits[127:0]   = random_bits();
    bits[255:128] = random_bits();
    return bits;
  endfunction

  task automatic drive_idle();
    logic [127:0] noise;
    logic [255:0] wide;
    in_valid <= 1'b0;
    noise = random_bits();
    start <= noise[0];
    target <= noise[1+:TARGET_TAPS*TARGET_W];
    llr_scale <= noise[64+:8];
    in_erasure <= noise[96+:BEAT];
    wide = random_wide();
    in_sample <= wide[BEAT*EQ_W-1:0];
    wide = random_wide();
    in_apriori <= wide[BEAT*LLR_W-1:0];
  endtask
  // verilator lint_on UNUSEDSIGNAL

  task automatic idle_cycle();
    idle_cycles++;
    drive_idle();
    @(negedge clk);
  endtask

  // Lanes past the end of the record carry the padding of the specification,
  // or random values where the beat is sent with noise, which the bank must
  // ignore as well
  // verilator lint_off UNUSEDSIGNAL
  task automatic drive_beat(int case_id, int unsigned beat, bit noise_padding);
    logic [127:0] noise;
    int unsigned index;
    noise = random_bits();
    for (int lane = 0; lane < BEAT; lane++) begin
      index = beat * BEAT + lane;
      if (index < RECORD_BITS) begin
        in_sample[lane]  <= case_sample(case_id, index);
        in_erasure[lane] <= case_erasure(case_id, index);
        in_apriori[lane] <= case_apriori(case_id, index);
      end else if (noise_padding) begin
        in_sample[lane]  <= noise[lane%16*8+:8];
        in_erasure[lane] <= noise[lane];
        in_apriori[lane] <= noise[lane%16*8+:LLR_W];
      end else begin
        in_sample[lane]  <= '0;
        in_erasure[lane] <= 1'b1;
        in_apriori[lane] <= '0;
      end
    end
  endtask

  task automatic send_sector(int case_id, send_mode_e mode);
    int unsigned sector;
    logic [127:0] noise;
    int unsigned waited;
    int unsigned cfg;
    if (sectors_sent >= MAX_SECTORS) $fatal(1, "too many sectors");
    sector = sectors_sent;
    sector_case[sector] = case_id;
    sectors_sent++;
    cfg = case_id * CFG_WORDS;
    for (int unsigned beat = 0; beat < RECORD_BEATS; beat++) begin
      if (mode == SEND_RANDOM) begin
        while (drive_random() % 100 >= valid_pct) idle_cycle();
        if (drive_random() % 100 < gap_pct) repeat (gap_cycles) idle_cycle();
      end else if (mode == SEND_MEDIA && beat != 0) begin
        repeat (BEAT_WORDS - 1) idle_cycle();
      end
      in_valid <= 1'b1;
      start <= (beat == 0);
      if (beat == 0) begin
        target    <= cfg_mem[cfg+CFG_TARGET][TARGET_TAPS*TARGET_W-1:0];
        llr_scale <= cfg_mem[cfg+CFG_SCALE][7:0];
      end else begin
        noise = random_bits();
        target    <= noise[TARGET_TAPS*TARGET_W-1:0];
        llr_scale <= noise[64+:8];
      end
      drive_beat(case_id, beat, mode == SEND_RANDOM);
      waited = 0;
      do begin
        @(negedge clk);
        if (++waited >= STALL_CYCLES) begin
          $error("sector %0d beat %0d not taken after %0d cycles", sector, beat, STALL_CYCLES);
          $display("TEST FAILED");
          $finish;
        end
      end while (!in_fire);
      if (beat == 0) first_in_cycle[sector] = cycle - 1;
      in_cycle[sector] = cycle - 1;
    end
  endtask
  // verilator lint_on UNUSEDSIGNAL

  task automatic wait_drain(string phase);
    int unsigned seen;
    int unsigned quiet;
    seen  = out_beats;
    quiet = 0;
    while (out_beats < sectors_sent * RECORD_BEATS) begin
      @(posedge clk);
      if (out_beats != seen) begin
        seen  = out_beats;
        quiet = 0;
      end else if (++quiet >= STALL_CYCLES) begin
        $error("%s: no output beat for %0d cycles, %0d of %0d beats out", phase, STALL_CYCLES,
               out_beats, sectors_sent * RECORD_BEATS);
        $display("TEST FAILED");
        $finish;
      end
    end
  endtask

  // Output ready
  always @(negedge clk) begin
    out_ready <= ready_always || (ready_random() % 100 < ready_pct);
  end

  // Monitor: comparison and output stability under backpressure
  logic held_valid;
  logic [BEAT-1:0][LLR_W-1:0] held_llr;
  logic [BEAT-1:0] held_hard;

  task automatic check_hold();
    if (out_valid && !out_ready) held_cycles++;
    if (held_valid && (!out_valid || out_llr !== held_llr || out_hard !== held_hard)) begin
      protocol_errors++;
      $error("output beat %0d changed or dropped while out_ready was low", out_beats);
    end
  endtask

  always @(posedge clk) begin
    if (monitor_on) begin
      check_hold();
      held_valid <= out_valid && !out_ready;
      held_llr   <= out_llr;
      held_hard  <= out_hard;
      if (out_valid && out_ready) check_beat();
    end
  end

  task automatic check_beat();
    int unsigned sector;
    int unsigned beat;
    int case_id;
    logic [EXPECT_BITS-1:0] expected;
    int expected_llr;
    int seen_llr;
    logic expected_hard;
    logic float_hard;
    sector = out_beats / RECORD_BEATS;
    beat   = out_beats % RECORD_BEATS;
    if (sector >= sectors_sent) begin
      protocol_errors++;
      $error("output beat %0d with no sector sent for it", out_beats);
      out_beats++;
      return;
    end
    case_id = sector_case[sector];
    for (int lane = 0; lane < BEAT; lane++) begin
      if (beat * BEAT + lane >= RECORD_BITS) begin
        if (out_llr[lane] !== '0 || out_hard[lane] !== 1'b0) begin
          protocol_errors++;
          $error("sector %0d: padding lane %0d of the last beat is not zero", sector, lane);
        end
        continue;
      end
      expected = expected_output(case_id, beat * BEAT + lane);
      expected_hard = expected[EXPECT_BITS-1];
      expected_llr = int'($signed(expected[EXPECT_BITS-2:0]));
      if (expected_llr > LMAX) expected_llr = LMAX;
      if (expected_llr < -LMAX) expected_llr = -LMAX;
      seen_llr   = int'($signed(out_llr[lane]));
      float_hard = case_float_hard(case_id, beat * BEAT + lane);
      compared++;
      case_compared[case_id]++;
      if (out_hard[lane] === float_hard) begin
        float_agree++;
        case_float_agree[case_id]++;
      end
      if (seen_llr != expected_llr || $isunknown(out_llr[lane])) llr_mismatches++;
      if (out_hard[lane] !== expected_hard) hard_mismatches++;
      if (seen_llr != expected_llr || $isunknown(
              out_llr[lane]
          ) || out_hard[lane] !== expected_hard) begin
        case_mismatches[case_id]++;
        if (reports < REPORT_LIMIT) begin
          reports++;
          $error("sector %0d (%s) sample %0d: LLR %0d hard %b, expected LLR %0d hard %b", sector,
                 case_names[case_id], beat * BEAT + lane, seen_llr, out_hard[lane], expected_llr,
                 expected_hard);
        end
      end
    end
    for (int i = 0; i < 2; i++) begin
      if (beat == mark_beat[i]) mark_cycle[sector][i] = cycle;
    end
    if (beat == RECORD_BEATS - 1) out_cycle[sector] = cycle;
    out_beats++;
  endtask

  function automatic real percent(int unsigned part, int unsigned whole);
    return whole == 0 ? 0.0 : 100.0 * part / whole;
  endfunction

  // Stimulus and checks
  int sectors;
  // verilator lint_off UNUSEDSIGNAL
  int unsigned full_sector;
  int unsigned media_sector;
  int unsigned stream_sector;
  // verilator lint_on UNUSEDSIGNAL
  int unsigned first_segment;
  int unsigned segment_span;
  real core_cycles;
  real bank_rate;
  int unsigned lag_full;
  int unsigned pass_cycles;
  int unsigned lag_media;
  real stream_cycles;
  int unsigned failures;

  initial begin
    cycle = 0;
    rst_n = 1'b0;
    monitor_on = 1'b0;
    held_valid = 1'b0;
    ready_always = 1'b0;
    valid_pct = 70;
    ready_pct = 60;
    gap_pct = 0;
    gap_cycles = 0;
    sectors = 3;
    sectors_sent = 0;
    out_beats = 0;
    compared = 0;
    llr_mismatches = 0;
    hard_mismatches = 0;
    float_agree = 0;
    protocol_errors = 0;
    held_cycles = 0;
    idle_cycles = 0;
    reports = 0;
    failures = 0;
    for (int case_id = 0; case_id < CASES; case_id++) begin
      case_compared[case_id] = 0;
      case_mismatches[case_id] = 0;
      case_float_agree[case_id] = 0;
    end
    if (!$value$plusargs("case_dir=%s", case_dir)) case_dir = "dv/tests/cases/det";
    void'($value$plusargs("sectors=%d", sectors));
    if (!$value$plusargs("stim_seed=%d", drive_state)) drive_state = $urandom;
    if (drive_state == 0) drive_state = 1;
    ready_state = drive_state ^ 32'h9e37_79b9;
    void'($value$plusargs("valid_pct=%d", valid_pct));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    // Long input gaps, which hold the cores between periods
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("gap_cycles=%d", gap_cycles));
    if (sectors < 1 || sectors + 2 + STREAM_SECTORS > MAX_SECTORS) begin
      $fatal(1, "+sectors out of range");
    end
    for (int case_id = 0; case_id < CASES; case_id++) load_case(case_id);

    // Throughput window: same core at both ends, after the cores have filled
    first_segment = 2 * DET_CORES;
    segment_span  = ((SEGMENTS - 2 - first_segment) / DET_CORES) * DET_CORES;
    mark_beat[0]  = first_segment * SEGMENT_BITS / BEAT;
    mark_beat[1]  = (first_segment + segment_span) * SEGMENT_BITS / BEAT;

    drive_idle();
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    monitor_on <= 1'b1;
    repeat (5) @(negedge clk);

    // Random gaps and backpressure, cases in turn
    for (int sector = 0; sector < sectors; sector++) send_sector(sector % CASES, SEND_RANDOM);
    drive_idle();
    wait_drain("random");

    // Input always valid, output always ready
    ready_always = 1'b1;
    repeat (20) @(negedge clk);
    full_sector = sectors_sent;
    send_sector(0, SEND_FULL);
    drive_idle();
    wait_drain("full rate");

    // Input at the media rate, 8 samples per cycle
    repeat (20) @(negedge clk);
    media_sector = sectors_sent;
    send_sector(1, SEND_MEDIA);
    drive_idle();
    wait_drain("media rate");

    // Records back to back, input always valid
    repeat (20) @(negedge clk);
    stream_sector = sectors_sent;
    for (int sector = 0; sector < STREAM_SECTORS; sector++) send_sector(sector % CASES, SEND_FULL);
    drive_idle();
    wait_drain("stream");

    // Nothing more may come out
    repeat (QUIET_CYCLES) @(posedge clk);

    core_cycles = real'(mark_cycle[full_sector][1] - mark_cycle[full_sector][0]) * DET_CORES /
        segment_span;
    bank_rate = real'(RECORD_BITS) / real'(out_cycle[full_sector] - first_in_cycle[full_sector]);
    lag_full = int'(out_cycle[full_sector] - in_cycle[full_sector]);
    pass_cycles = int'(out_cycle[full_sector] - first_in_cycle[full_sector]);
    lag_media = int'(out_cycle[media_sector] - in_cycle[media_sector]);
    stream_cycles = real'(out_cycle[stream_sector+STREAM_SECTORS-1] - out_cycle[stream_sector+1]) /
        (STREAM_SECTORS - 2);

    $display("det_exact LLR_W=%0d DET_CORES=%0d IO_LANES=%0d: %0d sectors, %0d samples compared",
             LLR_W, DET_CORES, IO_LANES, sectors_sent, compared);
    for (int case_id = 0; case_id < CASES; case_id++) begin
      $display(
          "  case %s: %0d samples, %0d mismatches, %0d hard decisions as the float model (%.3f%%)",
          case_names[case_id], case_compared[case_id], case_mismatches[case_id],
          case_float_agree[case_id], percent(case_float_agree[case_id], case_compared[case_id]));
    end
    $display("  mismatches: %0d LLR, %0d hard; float agreement %0d of %0d (%.3f%%)", llr_mismatches,
             hard_mismatches, float_agree, compared, percent(float_agree, compared));
    $display("  backpressure: %0d cycles with an output beat held, %0d input idle cycles",
             held_cycles, idle_cycles);
    $display("  throughput: %.2f cycles per 256 LLRs per core over %0d segments (specified %0d)",
             core_cycles, segment_span, CORE_CYCLES);
    $display("  bank rate: %.2f samples per cycle over the full-rate sector", bank_rate);
    $display(
        "  pass length: %0d cycles from the first input beat to the last output beat (limit %0d)",
        pass_cycles, PASS_LIMIT);
    $display("  lag of the last LLR after the last input beat: %0d cycles at 8 samples per cycle",
             lag_media);
    $display("  (limit %0d), %0d cycles with the input always valid", LAG_LIMIT, lag_full);
    $display("  stream: %.1f cycles per record back to back over %0d records (limit %.1f)",
             stream_cycles, STREAM_SECTORS - 2, STREAM_LIMIT);

    if (compared != sectors_sent * RECORD_BITS) begin
      failures++;
      $error("%0d samples compared, %0d sent", compared, sectors_sent * RECORD_BITS);
    end
    if (llr_mismatches != 0 || hard_mismatches != 0) begin
      failures++;
      $error("outputs differ from the model");
    end
    if (protocol_errors != 0) begin
      failures++;
      $error("%0d output protocol errors", protocol_errors);
    end
    if (core_cycles > CORE_CYCLES_LIMIT) begin
      failures++;
      $error("core throughput %.2f cycles per segment, above %.2f", core_cycles, CORE_CYCLES_LIMIT);
    end
    if (pass_cycles > PASS_LIMIT) begin
      failures++;
      $error("pass length %0d cycles, above %0d", pass_cycles, PASS_LIMIT);
    end
    if (stream_cycles > STREAM_LIMIT) begin
      failures++;
      $error("%.1f cycles per record back to back, above %.1f", stream_cycles, STREAM_LIMIT);
    end
    if (DET_CORES >= CORES_AT_MEDIA_RATE && lag_media > LAG_LIMIT) begin
      failures++;
      $error("lag %0d cycles at the media rate, above %0d", lag_media, LAG_LIMIT);
    end
    if (DET_CORES < CORES_AT_MEDIA_RATE) begin
      $display("  lag not checked: %0d cores cannot keep up with the media rate", DET_CORES);
    end

    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(2 * 400000);
    $error("watchdog: no end after 400000 cycles");
    $display("TEST FAILED");
    $finish;
  end

endmodule
