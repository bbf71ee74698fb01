// Sync-mark framer bring-up testbench
module kr_sync_tb #(
    parameter int LLR_W = 6
);
  timeunit 1ps; timeprecision 1ps;

  import kr_pkg::*;

  localparam int CH_PERIOD = 2083;
  localparam int BEAT_LANES = 2 * LANES;
  localparam int RECORD_STREAM_BITS = RECORD_WORDS * LANES;
  localparam int RECORD_BEATS = RECORD_STREAM_BITS / BEAT_LANES;
  // The mark windows take gate leads from the specified range widened by the
  // search margin on both sides
  localparam int LEAD_FIRST = -int'(SM1_SEARCH_BITS);
  localparam int LEAD_LAST = int'(READ_LEAD_MAX_BITS + SM1_SEARCH_BITS);
  localparam int LMAX = (1 << (LLR_W - 1)) - 1;
  localparam int MARK_SPACING = MARK2_START - MARK1_START;
  localparam int WINDOW1_FIRST = LEAD_FIRST + MARK1_START + MARK_BITS - 1;
  localparam int WINDOW1_LAST = LEAD_LAST + MARK1_START + MARK_BITS - 1;
  localparam int DATA_BEATS = MEDIA_BITS / LANES;
  localparam int WATCHDOG_SECTOR_CYCLES = 4_000;

  // Scenarios
  localparam int SC_CLEAN = 0;
  localparam int SC_ONE = 1;
  localparam int SC_TWO = 2;
  localparam int SC_SM2 = 3;
  localparam int SC_LOST = 4;
  localparam int SC_PREAMBLE = 5;
  localparam int SC_BOTH = 6;
  localparam int SCENARIOS = 7;

  logic clk;
  logic rst_n;
  logic seq_rx_start;
  logic in_valid;
  logic in_ready;
  logic [BEAT_LANES-1:0][LLR_W-1:0] in_llr;
  logic [BEAT_LANES-1:0] in_hard;
  logic out_valid;
  logic out_ready;
  logic [LANES-1:0][LLR_W-1:0] out_llr;
  logic [15:0] out_index;
  logic done;
  mark_e done_mark;

  kr_sync #(
      .LLR_W(LLR_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_rx_start   (seq_rx_start),
      .idet_sync_valid(in_valid),
      .idet_sync_ready(in_ready),
      .idet_sync_llr  (in_llr),
      .idet_sync_hard (in_hard),
      .sync_ilv_valid (out_valid),
      .sync_ilv_ready (out_ready),
      .sync_ilv_llr   (out_llr),
      .sync_ilv_index (out_index),
      .sync_sched_done(done),
      .sync_sched_mark(done_mark)
  );

  initial begin
    clk = 1'b0;
    forever #(CH_PERIOD / 2) clk = ~clk;
  end

  // One sector of the input stream and what the framing rule says about it
  class sector_c;
    int id;
    int scenario;
    int lead;
    bit data[MEDIA_BITS];
    bit stream[RECORD_STREAM_BITS];
    mark_e mark_model;
    int start_model;
    mark_e mark_intended;
    int start_intended;
  endclass

  function automatic bit mark_bit(logic [23:0] mark, int j);
    return mark[MARK_BITS-1-j];
  endfunction

  function automatic int distance_at(sector_c s, int last, logic [23:0] mark);
    int count = 0;
    for (int j = 0; j < MARK_BITS; j++) begin
      count += int'(s.stream[last-MARK_BITS+1+j] != mark_bit(mark, j));
    end
    return count;
  endfunction

  // Best match in a window, earliest on a tie, -1 for none
  function automatic int best_match(sector_c s, int first, int last, logic [23:0] mark);
    int best = -1;
    int best_distance = 3;
    for (int pos = first; pos <= last; pos++) begin
      int d = distance_at(s, pos, mark);
      if (d < best_distance) begin
        best_distance = d;
        best = pos;
      end
    end
    return best;
  endfunction

  function automatic void flip_in(sector_c s, int first, int length, int count);
    int picked[$];
    while (picked.size() < count) begin
      int pos = first + int'($urandom_range(length - 1));
      if (!(pos inside {picked})) picked.push_back(pos);
    end
    foreach (picked[k]) s.stream[picked[k]] = !s.stream[picked[k]];
  endfunction

  function automatic sector_c make_sector(int id, int scenario, int lead);
    sector_c s = new();
    int sm1_errors = 0;
    int sm2_errors = 0;
    int m1;
    int m2;
    int found;
    s.id = id;
    s.scenario = scenario;
    s.lead = lead;
    foreach (s.data[d]) s.data[d] = 1'($urandom);
    for (int t = 0; t < RECORD_STREAM_BITS; t++) begin
      int k = t - s.lead;
      bit value;
      if (k < 0) value = 1'($urandom);
      else if (k < MARK1_START) value = (k % 4) < 2;
      else if (k < BLOCK0_START) value = mark_bit(kr_code_pkg::SYNC_MARK1, k - MARK1_START);
      else if (k < MARK2_START) value = s.data[k-BLOCK0_START];
      else if (k < BLOCK1_START) value = mark_bit(kr_code_pkg::SYNC_MARK2, k - MARK2_START);
      else if (k < POSTAMBLE_START) value = s.data[k-BLOCK1_START+BLOCK0_BITS];
      else value = ((k - POSTAMBLE_START) % 4) < 2;
      s.stream[t] = value;
    end

    case (scenario)
      SC_ONE: sm1_errors = 1;
      SC_TWO: sm1_errors = 2;
      SC_SM2: begin
        sm1_errors = 3 + int'($urandom_range(5));
        sm2_errors = int'($urandom_range(2));
      end
      SC_LOST: begin
        sm1_errors = 3 + int'($urandom_range(5));
        sm2_errors = 3 + int'($urandom_range(5));
      end
      SC_PREAMBLE: flip_in(s, s.lead + MARK1_START - 48, 48, 3);
      SC_BOTH: begin
        sm1_errors = 2;
        sm2_errors = int'($urandom_range(2));
      end
      default: ;
    endcase
    m1 = s.lead + MARK1_START;
    m2 = s.lead + MARK2_START;
    flip_in(s, m1, MARK_BITS, sm1_errors);
    flip_in(s, m2, MARK_BITS, sm2_errors);

    if (scenario == SC_LOST) begin
      s.mark_intended = MARK_NONE;
    end else if (scenario == SC_SM2) begin
      s.mark_intended = MARK_SM2;
    end else begin
      s.mark_intended = MARK_SM1;
    end
    s.start_intended = s.lead + BLOCK0_START;

    // Framing rule, written from the unit specification
    found = best_match(s, WINDOW1_FIRST, WINDOW1_LAST, kr_code_pkg::SYNC_MARK1);
    if (found >= 0) begin
      s.mark_model  = MARK_SM1;
      s.start_model = found + 1;
    end else begin
      found = best_match(s, WINDOW1_FIRST + MARK_SPACING, WINDOW1_LAST + MARK_SPACING,
                         kr_code_pkg::SYNC_MARK2);
      s.mark_model = (found >= 0) ? MARK_SM2 : MARK_NONE;
      s.start_model = found + 1 - MARK_SPACING;
    end
    return s;
  endfunction

  // LLR of stream bit t: sign of the hard decision, magnitude from the position
  function automatic logic [LLR_W-1:0] llr_of(sector_c s, int t);
    int magnitude = 1 + int'((32'(s.id) * 32'd40503 + 32'(t) * 32'd2654435761) >> 16) % LMAX;
    return LLR_W'(s.stream[t] ? -magnitude : magnitude);
  endfunction

  function automatic int stream_bit_of(int start, int d);
    return start + d + ((d >= BLOCK0_BITS) ? MARK_BITS : 0);
  endfunction

  // Knobs
  int in_busy;
  int out_busy;
  int sectors;
  int reset_mid;
  int late_start;
  int errors;
  int cycle;
  int scenario_seen[SCENARIOS];
  int diverged;

  sector_c undecided[$];
  sector_c framed[$];
  int beat_in_sector;
  int window_end_cycle;
  int window_end_beat;
  int decide_latency_min;
  int decide_latency_max;
  int first_beat_latency_min;
  int done_cycle;
  bit waiting_first;
  int beats_out;

  initial begin
    if (!$value$plusargs("in_busy=%d", in_busy)) in_busy = 30;
    if (!$value$plusargs("out_busy=%d", out_busy)) out_busy = 30;
    if (!$value$plusargs("sectors=%d", sectors)) sectors = 14;
    if (!$value$plusargs("reset_mid=%d", reset_mid)) reset_mid = 0;
    if (!$value$plusargs("late_start=%d", late_start)) late_start = 20;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > (RECORD_BEATS * 100 / (100 - in_busy) + DATA_BEATS * 100 / (100 - out_busy)
        + WATCHDOG_SECTOR_CYCLES) * (sectors + SCENARIOS + 2)) begin
      $error("watchdog: no end after %0d cycles (input beat %0d, %0d undecided, %0d framed)",
             cycle, beat_in_sector, undecided.size(), framed.size());
      $finish;
    end
  end

  // Output side
  always @(posedge clk) begin
    out_ready <= rst_n && (int'($urandom_range(99)) >= out_busy);
  end

  always @(posedge clk) begin
    if (rst_n && done) begin
      if (undecided.size() == 0) begin
        $error("framing decided with no sector in flight");
        errors++;
      end else begin
        automatic sector_c s = undecided.pop_front();
        if (done_mark != s.mark_model) begin
          $error("sector %0d: mark %s, expected %s", s.id, done_mark.name(), s.mark_model.name());
          errors++;
        end
        if (s.mark_model != s.mark_intended || (s.mark_model != MARK_NONE
            && s.start_model != s.start_intended)) begin
          // Only a corrupted SM1 can give way to a random match in the data
          if (s.scenario == SC_SM2 || s.scenario == SC_LOST) begin
            $display("note: sector %0d matched a random window of the data", s.id);
            diverged++;
          end else begin
            $error("sector %0d: framing rule found %s at %0d, the mark is at %0d", s.id,
                   s.mark_model.name(), s.start_model, s.start_intended);
            errors++;
          end
        end
        scenario_seen[s.scenario]++;
        if (s.mark_model != MARK_NONE) framed.push_back(s);
        if (window_end_cycle >= 0) begin
          automatic int latency = cycle - window_end_cycle;
          if (latency < decide_latency_min) decide_latency_min = latency;
          if (latency > decide_latency_max) decide_latency_max = latency;
        end
        done_cycle <= cycle;
        waiting_first <= (s.mark_model != MARK_NONE) && framed.size() == 1 && !out_valid;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && waiting_first) begin
      automatic int latency = cycle - done_cycle;
      if (latency < first_beat_latency_min) first_beat_latency_min = latency;
      waiting_first <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      if (framed.size() == 0) begin
        $error("output beat %0d with no framed sector", out_index);
        errors++;
      end else begin
        automatic sector_c s = framed[0];
        automatic int d0 = int'(out_index);
        for (int lane = 0; lane < LANES; lane++) begin
          automatic int t = stream_bit_of(s.start_model, d0 + lane);
          automatic logic [LLR_W-1:0] want = llr_of(s, t);
          if (out_llr[lane] !== want) begin
            $error("sector %0d index %0d: LLR %0d, expected %0d (stream bit %0d)", s.id, d0 + lane,
                   $signed(out_llr[lane]), $signed(want), t);
            errors++;
          end
          // A positive LLR stands for a 0
          if (s.start_model == s.start_intended && out_llr[lane][LLR_W-1] !== s.data[d0+lane]) begin
            $error("sector %0d index %0d: not the data bit of that index", s.id, d0 + lane);
            errors++;
          end
        end
        beats_out++;
        if (d0 == MEDIA_BITS - LANES) begin
          void'(framed.pop_front());
        end
      end
    end
  end

  // Input side
  task automatic drive_sector(sector_c s, bit holding);
    beat_in_sector = 0;
    while (beat_in_sector < RECORD_BEATS) begin
      if (!holding && int'($urandom_range(99)) < in_busy) begin
        in_valid <= 1'b0;
        @(posedge clk);
        continue;
      end
      in_valid <= 1'b1;
      for (int lane = 0; lane < BEAT_LANES; lane++) begin
        int t = beat_in_sector * BEAT_LANES + lane;
        in_hard[lane] <= s.stream[t];
        in_llr[lane]  <= llr_of(s, t);
      end
      do @(posedge clk); while (!in_ready);
      holding = 1'b0;
      if (beat_in_sector == WINDOW1_LAST / BEAT_LANES && s.mark_model == MARK_SM1) begin
        window_end_cycle = cycle;
      end else if (beat_in_sector == (WINDOW1_LAST + MARK_SPACING) / BEAT_LANES
          && s.mark_model != MARK_SM1) begin
        window_end_cycle = cycle;
      end
      beat_in_sector++;
    end
    in_valid <= 1'b0;
  endtask

  task automatic pulse_start();
    seq_rx_start <= 1'b1;
    @(posedge clk);
    seq_rx_start <= 1'b0;
  endtask

  // The first sectors take the ends of the specified lead range and of the windows
  function automatic int draw_lead(int n);
    case (n)
      0: return int'(READ_LEAD_MAX_BITS);
      1: return 0;
      2: return LEAD_LAST;
      3: return LEAD_FIRST;
      default: return LEAD_FIRST + int'($urandom_range(LEAD_LAST - LEAD_FIRST));
    endcase
  endfunction

  task automatic run_sectors(int count, int first_id);
    for (int n = 0; n < count; n++) begin
      automatic int scenario = (n < SCENARIOS) ? n : int'($urandom_range(SCENARIOS - 1));
      automatic sector_c s = make_sector(first_id + n, scenario, draw_lead(n));
      automatic bit holding = 1'b0;
      window_end_cycle = -1;
      if (int'($urandom_range(99)) < late_start) begin
        // Present the first beat before its start and hold it there
        holding = 1'b1;
        in_valid <= 1'b1;
        for (int lane = 0; lane < BEAT_LANES; lane++) begin
          in_hard[lane] <= s.stream[lane];
          in_llr[lane]  <= llr_of(s, lane);
        end
        repeat (1 + $urandom_range(
            8
        )) begin
          @(posedge clk);
          if (in_ready) begin
            $error("first beat of sector %0d accepted before its start", s.id);
            errors++;
          end
        end
      end
      undecided.push_back(s);
      pulse_start();
      drive_sector(s, holding);
    end
  endtask

  task automatic drain();
    while (undecided.size() != 0 || framed.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  initial begin
    rst_n = 1'b0;
    seq_rx_start = 1'b0;
    in_valid = 1'b0;
    in_llr = '0;
    in_hard = '0;
    errors = 0;
    diverged = 0;
    beats_out = 0;
    decide_latency_min = 1 << 30;
    decide_latency_max = -1;
    first_beat_latency_min = 1 << 30;
    waiting_first = 1'b0;
    repeat (5) @(posedge clk);
    if (in_ready !== 1'b0) begin
      $error("input ready in reset");
      errors++;
    end
    rst_n <= 1'b1;

    // Start in the first cycle after reset
    run_sectors(sectors, 0);

    if (reset_mid != 0) begin
      automatic sector_c s = make_sector(1000, SC_CLEAN, draw_lead(SCENARIOS));
      undecided.push_back(s);
      pulse_start();
      fork
        drive_sector(s, 1'b0);
        repeat (200 + $urandom_range(3000)) @(posedge clk);
      join_any
      disable fork;
      rst_n <= 1'b0;
      in_valid <= 1'b0;
      @(posedge clk);
      undecided.delete();
      framed.delete();
      repeat (3) begin
        @(posedge clk);
        if (in_ready !== 1'b0 || out_valid !== 1'b0) begin
          $error("ports open in reset");
          errors++;
        end
      end
      rst_n <= 1'b1;
      run_sectors(SCENARIOS, 2000);
    end

    drain();

    for (int k = 0; k < SCENARIOS; k++) begin
      if (scenario_seen[k] == 0) begin
        $error("scenario %0d never ran", k);
        errors++;
      end
    end
    $display(
        "sync: %0d output beats, decision latency %0d to %0d cycles, %s %0d cycles after done, %s",

        beats_out, decide_latency_min, decide_latency_max, "first beat", first_beat_latency_min,
        $sformatf("%0d random matches", diverged));
    if (errors == 0) $display("PASS");
    else $error("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
