// Bring-up testbench for kr_det: noiseless samples of random NRZ data, hard
// decisions and LLR signs checked against the data, every beat written out
// for the comparison with the detector model, and throughput and lag measured
module tb_kr_det;

  import kr_pkg::*;

  // Testbench processes update shared state with blocking assignments
  // verilator lint_off BLKSEQ
  // verilator lint_off PROCASSINIT
  // The output monitor samples the reset that the design uses asynchronously
  // verilator lint_off SYNCASYNCNET

  parameter int unsigned LLR_W = 6;
  parameter int unsigned DET_CORES = 10;
  parameter int unsigned IO_LANES = 2 * LANES;

  localparam real HALF_NS = 1.0415;
  localparam int unsigned BEAT = IO_LANES;
  localparam int unsigned RECORD_BEATS = (RECORD_BITS + BEAT - 1) / BEAT;
  localparam int unsigned HISTORY = TARGET_TAPS - 1;
  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam logic [31:0] DEFAULT_TARGET = 32'h1028_2810;
  localparam logic [7:0] DEFAULT_TARGET4 = 8'h00;
  localparam logic [7:0] DEFAULT_SCALE = 8'h20;
  localparam logic [39:0] OTHER_TARGET = 40'hF8_1830_2008;
  localparam logic [7:0] OTHER_SCALE = 8'h48;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  initial forever #(HALF_NS) clk = ~clk;

  // Device under test
  logic                                 start = 1'b0;
  logic [TARGET_TAPS-1:0][TARGET_W-1:0] target = {DEFAULT_TARGET4, DEFAULT_TARGET};
  logic [            7:0]               llr_scale = DEFAULT_SCALE;
  logic                                 in_valid = 1'b0;
  logic                                 in_ready;
  logic [       BEAT-1:0][    EQ_W-1:0] in_sample = '0;
  logic [       BEAT-1:0]               in_erasure = '0;
  logic [       BEAT-1:0][   LLR_W-1:0] in_apriori = '0;
  logic                                 out_valid;
  logic                                 out_ready = 1'b0;
  logic [       BEAT-1:0][   LLR_W-1:0] out_llr;
  logic [       BEAT-1:0]               out_hard;

  kr_det #(
      .LLR_W    (LLR_W),
      .DET_CORES(DET_CORES),
      .IO_LANES (IO_LANES)
  ) u_dut (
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

  // Run settings
  int unsigned sectors = 2;
  int unsigned in_gap_percent = 0;
  int unsigned out_stall_percent = 0;
  int unsigned in_spacing = 1;
  int unsigned erase_percent = 0;
  int unsigned apriori_percent = 0;
  int unsigned reset_beat = 0;
  int unsigned contrary_percent = 0;
  bit          other_settings = 1'b0;
  string       out_dir = "";
  int          beat_file = 0;

  // Data: every sector gets random bits and random history before bit 0
  bit          data_bits             [$];
  bit          check_hard            [$];
  bit          check_llr             [$];
  int unsigned contrary_priors = 0;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic signed [EQ_W-1:0] ideal_sample(
      input logic [TARGET_TAPS-1:0][TARGET_W-1:0] taps, input bit bits[TARGET_TAPS]);
    int sum;
    sum = 0;
    for (int n = 0; n < TARGET_TAPS; n++) begin
      sum += (bits[n] ? 1 : -1) * int'($signed(taps[n]));
    end
    return EQ_W'(sum);
  endfunction

  // Input driver
  int unsigned in_beats = 0;
  int unsigned last_in_cycle = 0;
  int unsigned first_in_cycle = 0;

  task automatic send_sectors(input int unsigned count, input int unsigned beat_limit);
    for (int s = 0; s < int'(count); s++) begin
      bit history[$];
      bit window[TARGET_TAPS];
      logic [TARGET_TAPS-1:0][TARGET_W-1:0] sector_target;
      logic [7:0] sector_scale;
      int since_erasure;
      int since_contrary;
      sector_target = (other_settings && (s % 2 == 1)) ? OTHER_TARGET :
          {DEFAULT_TARGET4, DEFAULT_TARGET};
      sector_scale = (other_settings && (s % 2 == 1)) ? OTHER_SCALE : DEFAULT_SCALE;
      since_erasure = 0;
      since_contrary = 0;
      for (int h = 0; h < int'(HISTORY); h++) history.push_back(1'($urandom));
      for (int b = 0; b < int'(RECORD_BEATS); b++) begin
        logic [BEAT-1:0][EQ_W-1:0] samples;
        logic [BEAT-1:0] erasures;
        logic [BEAT-1:0][LLR_W-1:0] priors;
        for (int i = 0; i < int'(BEAT); i++) begin
          bit value;
          int magnitude;

          // Padding past the end of the record, garbage that the bank ignores
          if (b * BEAT + i >= RECORD_BITS) begin
            samples[i]  = EQ_W'($urandom);
            erasures[i] = 1'($urandom);
            priors[i]   = LLR_W'($urandom);
            continue;
          end

          value = 1'($urandom);
          data_bits.push_back(value);

          // Erasures at least five samples apart and none in the last four
          // samples, which are all that the last bits of a sector are seen in
          since_erasure++;
          erasures[i] = (since_erasure > 5) && ($urandom_range(99, 0) < erase_percent) &&
              (b * BEAT + i < RECORD_BITS - HISTORY);
          if (erasures[i]) since_erasure = 0;

          // A-priori LLRs that agree with the data, so decisions stay exact
          magnitude = ($urandom_range(99, 0) < apriori_percent) ?
              int'($urandom_range((1 << (LLR_W - 1)) - 1, 1)) : 0;
          check_hard.push_back(contrary_percent == 0);
          check_llr.push_back(contrary_percent == 0);

          // A rare strong a-priori LLR against the data. An error event that
          // flips it can win over a long stretch of the target's spectral null,
          // so in such a run no decision is sure to follow the data, and only
          // the model comparison checks them.
          since_contrary++;
          if (since_contrary > 64 && $urandom_range(99, 0) < contrary_percent) begin
            since_contrary = 0;
            contrary_priors++;
            magnitude = -int'($urandom_range((1 << (LLR_W - 1)) - 1, (1 << (LLR_W - 2))));
          end
          priors[i] = LLR_W'(value ? -magnitude : magnitude);

          history.push_back(value);
          for (int n = 0; n < int'(TARGET_TAPS); n++) window[n] = history[history.size()-1-n];
          samples[i] = ideal_sample(sector_target, window);

          // An erased sample carries garbage, which the detector must ignore
          if (erasures[i]) samples[i] = EQ_W'($urandom);
          void'(history.pop_front());
        end
        for (int idle = 1; idle < int'(in_spacing); idle++) begin
          in_valid <= 1'b0;
          @(posedge clk);
        end
        while (in_gap_percent != 0 && $urandom_range(
            99, 0
        ) < in_gap_percent) begin
          in_valid <= 1'b0;
          @(posedge clk);
        end
        in_valid <= 1'b1;
        start    <= (b == 0);

        // Settings count only with the start beat, so they are garbage elsewhere
        if (b == 0 || !other_settings) begin
          target    <= sector_target;
          llr_scale <= sector_scale;
        end else begin
          target    <= {$urandom, 8'($urandom)};
          llr_scale <= 8'($urandom);
        end
        in_sample  <= samples;
        in_erasure <= erasures;
        in_apriori <= priors;
        do @(posedge clk); while (!in_ready);
        if (beat_file != 0) begin
          $fdisplay(beat_file, "I %0d %h %h %h %h %h", start, target, llr_scale, in_sample,
                    in_erasure, in_apriori);
        end
        if (in_beats == 0) first_in_cycle = cycle;
        in_beats++;
        last_in_cycle = cycle;
        if (in_beats == beat_limit) return;
      end
    end
    in_valid <= 1'b0;
    start    <= 1'b0;
  endtask

  // Output checker
  int unsigned out_beats = 0;
  int unsigned last_out_cycle = 0;
  int unsigned llr_min_magnitude = 1 << LLR_W;

  // The monitor marks a reset in the beat file at the first edge that sees
  // it, after every output beat taken before it
  bit          out_running = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      out_ready <= (out_stall_percent == 0) || ($urandom_range(99, 0) >= out_stall_percent);
    end
    if (!rst_n && out_running && beat_file != 0) $fdisplay(beat_file, "R");
    out_running = rst_n;
    if (rst_n && out_valid && out_ready) begin
      if (beat_file != 0) $fdisplay(beat_file, "O %h %h", out_llr, out_hard);
      for (int i = 0; i < int'(BEAT); i++) begin
        int unsigned position;
        int unsigned index;
        int          llr;
        bit          expected;
        position = (out_beats % RECORD_BEATS) * BEAT + i;
        index = (out_beats / RECORD_BEATS) * RECORD_BITS + position;
        llr = int'($signed(out_llr[i]));
        if (position >= RECORD_BITS) begin
          if (out_llr[i] !== '0 || out_hard[i] !== 1'b0) begin
            $error("output beat %0d: padding lane %0d is not zero", out_beats, i);
            errors++;
          end
          continue;
        end
        if (index >= data_bits.size()) begin
          $error("output beat %0d has no input sample", out_beats);
          errors++;
          break;
        end
        expected = data_bits[index];
        if (check_hard[index] && out_hard[i] !== expected) begin
          if (errors < 20)
            $error("bit %0d: hard decision %b, data %b", index, out_hard[i], expected);
          errors++;
        end
        if (check_llr[index] && ((expected && llr >= 0) || (!expected && llr <= 0))) begin
          if (errors < 20) $error("bit %0d: LLR %0d against data %b", index, llr, expected);
          errors++;
        end
        if ((llr < 0 ? -llr : llr) < int'(llr_min_magnitude)) begin
          llr_min_magnitude = (llr < 0) ? -llr : llr;
        end
      end
      out_beats++;
      last_out_cycle = cycle;
    end
  end

  // Core 0 segment starts
  int unsigned core_starts = 0;
  int unsigned core_last_start = 0;
  int unsigned core_gap_min = 0;
  int unsigned core_gap_max = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.g_core[0].u_core.seg_begin) begin
      if (core_starts > 0) begin
        int unsigned gap;
        gap = cycle - core_last_start;
        if (core_starts == 1 || gap < core_gap_min) core_gap_min = gap;
        if (gap > core_gap_max) core_gap_max = gap;
      end
      core_starts++;
      core_last_start = cycle;
    end
  end

  // Branch metrics of every metric unit, from its ports and the formula. A
  // table load takes effect after its clock edge, so a sample in the same
  // cycle still sees the table before it.
  localparam int unsigned RECURSIONS = 3;
  localparam int unsigned BRANCHES = 32;
  localparam int unsigned BM_W = 10;
  localparam int unsigned BM_LATENCY = 4;

  typedef logic [BRANCHES-1:0][BM_W-1:0] metrics_t;

  int unsigned metric_checks = 0;

  function automatic metrics_t branch_metrics(input int ideal[BRANCHES], input int value,
                                              input bit erased, input int apriori, input int scale);
    metrics_t metrics;
    for (int j = 0; j < int'(BRANCHES); j++) begin
      int error;
      int distance;
      error = (value > ideal[j]) ? value - ideal[j] : ideal[j] - value;
      if (error > 255) error = 255;
      distance = erased ? 0 : (error * error * scale) >>> 13;
      if (distance > 255) distance = 255;
      metrics[j] = BM_W'((((j & 1) == 0) ? apriori : -apriori) - distance);
    end
    return metrics;
  endfunction

  for (genvar c = 0; c < int'(DET_CORES); c++) begin : g_core_check
    for (genvar r = 0; r < int'(RECURSIONS); r++) begin : g_metric_check
      int                        ideal    [BRANCHES];
      metrics_t                  expected [       $];
      bit       [BM_LATENCY-1:0] due = '0;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ideal = '{default: 0};
          expected.delete();
          due = '0;
        end else begin
          if (due[BM_LATENCY-1]) begin
            metrics_t wanted;
            wanted = expected.pop_front();
            metric_checks++;
            if (u_dut.g_core[c].u_core.g_metric[r].u_bm.metric_q !== wanted) begin
              if (errors < 20)
                $error(
                    "core %0d recursion %0d: branch metrics %h, expected %h",
                    c,
                    r,
                    u_dut.g_core[c].u_core.g_metric[r].u_bm.metric_q,
                    wanted
                );
              errors++;
            end
          end
          due = {due[BM_LATENCY-2:0], u_dut.g_core[c].u_core.g_metric[r].u_bm.sample_valid};
          if (u_dut.g_core[c].u_core.g_metric[r].u_bm.sample_valid) begin
            expected.push_back(branch_metrics(
                               ideal,
                               int'(u_dut.g_core[c].u_core.g_metric[r].u_bm.sample_value),
                               u_dut.g_core[c].u_core.g_metric[r].u_bm.sample_erased,
                               int'(u_dut.g_core[c].u_core.g_metric[r].u_bm.sample_apriori),
                               int'(u_dut.g_core[c].u_core.g_metric[r].u_bm.sample_scale)
                               ));
          end
          if (u_dut.g_core[c].u_core.g_metric[r].u_bm.table_load) begin
            for (int j = 0; j < int'(BRANCHES); j++) begin
              ideal[j] = 0;
              for (int n = 0; n < int'(TARGET_TAPS); n++) begin
                ideal[j] += (((j >> n) & 1) != 0 ? 1 : -1) *
                    int'($signed(u_dut.g_core[c].u_core.g_metric[r].u_bm.table_target[n]));
              end
            end
          end
        end
      end
    end
  end

  // Hard stop. The sender waits on in_ready, so a bank that stalls would hold
  // the main sequence past its own watchdog.
  initial begin
    wait (cycle >= WATCHDOG_CYCLES + 1000);
    $error("FAIL tb_kr_det: no end after %0d cycles (watchdog)", cycle);
    $finish;
  end

  // Core 0 busy cycles per segment: from a start to the end of its tail period
  initial begin
    if (!$value$plusargs("sectors=%d", sectors)) sectors = 2;
    if (!$value$plusargs("in_gap=%d", in_gap_percent)) in_gap_percent = 0;
    if (!$value$plusargs("out_stall=%d", out_stall_percent)) out_stall_percent = 0;
    if (!$value$plusargs("in_spacing=%d", in_spacing)) in_spacing = 1;
    if (!$value$plusargs("erase=%d", erase_percent)) erase_percent = 0;
    if (!$value$plusargs("apriori=%d", apriori_percent)) apriori_percent = 0;
    if (!$value$plusargs("reset_beat=%d", reset_beat)) reset_beat = 0;
    if (!$value$plusargs("contrary=%d", contrary_percent)) contrary_percent = 0;
    other_settings = $test$plusargs("other_settings");
    if ($value$plusargs("out=%s", out_dir)) begin
      beat_file = $fopen({out_dir, "/det_beats.txt"}, "w");
      if (beat_file == 0) begin
        $error("cannot write %s/det_beats.txt", out_dir);
        errors++;
      end else begin
        $fdisplay(beat_file, "W %0d %0d", LLR_W, IO_LANES);
      end
    end
    if (contrary_percent != 0 && beat_file == 0) begin
      $error("a-priori inputs against the data need +out for the model comparison");
      errors++;
    end
    $display(
        "LLR_W %0d, DET_CORES %0d, IO_LANES %0d, %0d sectors, a beat at most every %0d cycles,",
        LLR_W, DET_CORES, IO_LANES, sectors, in_spacing);
    $display("input gaps %0d%%, output stalls %0d%%, erasures %0d%%, a-priori inputs %0d%%",
             in_gap_percent, out_stall_percent, erase_percent, apriori_percent);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Reset in mid-traffic, then a new stream from the first cycle after it
    if (reset_beat != 0) begin
      send_sectors(1, reset_beat);
      repeat ($urandom_range(40, 0)) @(posedge clk);
      $display("reset after %0d input and %0d output beats", in_beats, out_beats);
      rst_n    <= 1'b0;
      in_valid <= 1'b0;
      start    <= 1'b0;
      repeat (3) @(posedge clk);
      data_bits.delete();
      check_hard.delete();
      check_llr.delete();
      contrary_priors = 0;
      in_beats    = 0;
      out_beats   = 0;
      core_starts = 0;
      rst_n <= 1'b1;
    end

    fork
      send_sectors(sectors, 0);
      begin
        while (cycle < WATCHDOG_CYCLES && out_beats < sectors * RECORD_BEATS) @(posedge clk);
      end
    join
    repeat (400) @(posedge clk);

    if (out_beats != in_beats) begin
      $error("%0d output beats for %0d input beats", out_beats, in_beats);
      errors++;
    end
    if (in_beats != sectors * RECORD_BEATS) begin
      $error("only %0d of %0d input beats taken (watchdog)", in_beats, sectors * RECORD_BEATS);
      errors++;
    end

    $display("input beats %0d, output beats %0d, smallest LLR magnitude %0d", in_beats, out_beats,
             llr_min_magnitude);
    $display("%0d a-priori inputs against the data", contrary_priors);
    $display("input cycles %0d (first %0d, last %0d), %0.2f samples per cycle",
             last_in_cycle - first_in_cycle + 1, first_in_cycle, last_in_cycle,
             real'(in_beats * BEAT) / real'(last_in_cycle - first_in_cycle + 1));
    $display("core 0: %0d segments, start to start %0d to %0d cycles", core_starts, core_gap_min,
             core_gap_max);
    $display("last output beat %0d cycles after the last input beat",
             last_out_cycle - last_in_cycle);
    $display("%0d branch metric vectors checked", metric_checks);
    if (metric_checks == 0) begin
      $error("no branch metrics checked");
      errors++;
    end
    if (beat_file != 0) $fclose(beat_file);
    if (errors == 0) $display("PASS tb_kr_det");
    else $error("FAIL tb_kr_det: %0d errors", errors);
    $finish;
  end

endmodule
