// Decoder unit testbench, checked value for value against the fixed-point model
module tb_ldpc_exact;

  // The monitor updates round records that the driver reads in the same cycle
  // verilator lint_off BLKSEQ
  // The monitor samples the reset like any other input
  // verilator lint_off SYNCASYNCNET

  parameter int unsigned LLR_W = 6;
  parameter int unsigned DEC_CPC = 2;

  localparam int unsigned CIRC = kr_code_pkg::CIRC;
  localparam int unsigned CODE_COLS = kr_code_pkg::CODE_COLS;
  localparam int unsigned CODE_ROWS = kr_code_pkg::CODE_ROWS;
  localparam int unsigned PAYLOAD_CIRCS = kr_pkg::PAYLOAD_CIRCS;
  localparam int unsigned LOAD_BEATS = CODE_COLS / DEC_CPC;
  localparam int unsigned HD_BEATS = (PAYLOAD_CIRCS + DEC_CPC - 1) / DEC_CPC;
  localparam int unsigned MAX_ROUNDS = 64;
  localparam int unsigned META_WORDS = 8;
  localparam int unsigned ROUND_WATCHDOG = 60_000;
  localparam int unsigned MAX_ITERS = 4;
  localparam int unsigned ABORT_DRAIN = 9;
  localparam int unsigned FLAG_ZERO_INPUT = 1;
  localparam int unsigned FLAG_START_IN_DONE = 2;

  localparam int unsigned ABORT_NONE = 0;
  localparam int unsigned ABORT_LOAD = 1;
  localparam int unsigned ABORT_ITERATING = 2;
  localparam int unsigned ABORT_OUTPUT = 3;
  localparam int unsigned ABORT_RESET = 4;

  localparam int unsigned READY_HIGH = 0;
  localparam int unsigned READY_HALF = 1;

  typedef logic [CIRC-1:0][LLR_W-1:0] llr_row_t;
  typedef logic [CIRC-1:0] hd_row_t;
  typedef logic [DEC_CPC-1:0][CIRC-1:0][LLR_W-1:0] llr_beat_t;
  typedef logic [DEC_CPC-1:0][CIRC-1:0] hd_beat_t;

  // Clock and reset
  logic clk;
  logic rst_n;
  int   cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  logic sched_ldpc_start;
  logic [2:0] sched_ldpc_local_iters;
  logic sched_ldpc_abort;
  logic ldpc_sched_busy;
  logic ldpc_sched_done;
  logic ldpc_sched_converged;
  logic [2:0] ldpc_sched_iters;
  logic ldpc_ilv_load_req;
  logic ilv_ldpc_load_valid;
  logic [7:0] ilv_ldpc_load_circ;
  llr_beat_t ilv_ldpc_load_llr;
  logic ldpc_ilv_export_valid;
  logic [7:0] ldpc_ilv_export_circ;
  llr_beat_t ldpc_ilv_export_llr;
  logic ilv_ldpc_export_ready;
  logic ldpc_sched_hd_valid;
  logic [7:0] ldpc_sched_hd_circ;
  hd_beat_t ldpc_sched_hd;
  logic sched_ldpc_hd_ready;

  kr_ldpc #(
      .LLR_W  (LLR_W),
      .DEC_CPC(DEC_CPC)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sched_ldpc_start      (sched_ldpc_start),
      .sched_ldpc_local_iters(sched_ldpc_local_iters),
      .sched_ldpc_abort      (sched_ldpc_abort),
      .ldpc_sched_busy       (ldpc_sched_busy),
      .ldpc_sched_done       (ldpc_sched_done),
      .ldpc_sched_converged  (ldpc_sched_converged),
      .ldpc_sched_iters      (ldpc_sched_iters),
      .ldpc_ilv_load_req     (ldpc_ilv_load_req),
      .ilv_ldpc_load_valid   (ilv_ldpc_load_valid),
      .ilv_ldpc_load_circ    (ilv_ldpc_load_circ),
      .ilv_ldpc_load_llr     (ilv_ldpc_load_llr),
      .ldpc_ilv_export_valid (ldpc_ilv_export_valid),
      .ldpc_ilv_export_circ  (ldpc_ilv_export_circ),
      .ldpc_ilv_export_llr   (ldpc_ilv_export_llr),
      .ilv_ldpc_export_ready (ilv_ldpc_export_ready),
      .ldpc_sched_hd_valid   (ldpc_sched_hd_valid),
      .ldpc_sched_hd_circ    (ldpc_sched_hd_circ),
      .ldpc_sched_hd         (ldpc_sched_hd),
      .sched_ldpc_hd_ready   (sched_ldpc_hd_ready)
  );

  // Case data
  string case_dir;
  string out_dir;
  bit stray_beats;
  logic [31:0] config_words[4];
  logic [31:0] meta_words[MAX_ROUNDS*META_WORDS];
  llr_row_t llr_rows[CODE_COLS];
  llr_row_t capture_ext[CODE_COLS];
  hd_row_t capture_hd[PAYLOAD_CIRCS];
  int rounds;
  int issue_cycles;

  // Current round, set by the driver
  int round_number;
  int round_abort;
  int round_abort_at;
  int round_ready;
  int round_converged;
  int round_iters;
  int round_limit;
  int round_flags;
  bit round_active;
  bit start_right_away;
  bit start_taken;
  int start_cycle;

  // Monitor records, in cycles of the posedge that sampled them
  int t_start;
  int t_req_rise;
  int t_req_fall;
  int t_last_beat;
  int t_busy_rise;
  int t_busy_fall;
  int t_first_valid;
  int t_last_out;
  int t_done;
  int t_abort;
  int beats_loaded;
  int out_beats;
  int done_count;
  bit seen_converged;
  int seen_iters;
  bit req_prev;
  bit busy_prev;
  bit export_held;
  bit hd_held;
  bit wrong_stream;
  bit out_gap;
  logic [7:0] held_circ;
  llr_beat_t held_llr;
  hd_beat_t held_hd;

  // Totals
  int errors;
  int compared;
  int round_mismatches;
  int aborts_done;
  int resets_done;
  int timing_rounds;
  int back_to_back;

  function automatic void fail(string text);
    errors++;
    if (errors <= 40) $display("ERROR round %0d cycle %0d: %s", round_number, cycle, text);
  endfunction

  // Monitor
  function automatic void reset_round_records();
    t_start = -1;
    t_req_rise = -1;
    t_req_fall = -1;
    t_last_beat = -1;
    t_busy_rise = -1;
    t_busy_fall = -1;
    t_first_valid = -1;
    t_last_out = -1;
    t_done = -1;
    t_abort = -1;
    beats_loaded = 0;
    out_beats = 0;
    done_count = 0;
    seen_converged = 0;
    seen_iters = 0;
    export_held = 0;
    hd_held = 0;
    wrong_stream = 0;
    out_gap = 0;
  endfunction

  // Values are compared with the model after the run, from the captures
  function automatic void take_export_beat();
    int circ;
    circ = int'(ldpc_ilv_export_circ);
    if (circ != out_beats * DEC_CPC) begin
      fail($sformatf("export beat %0d has index %0d", out_beats, circ));
    end
    for (int d = 0; d < DEC_CPC; d++) begin
      if (circ + d < CODE_COLS) capture_ext[circ+d] = ldpc_ilv_export_llr[d];
    end
  endfunction

  function automatic void take_hd_beat();
    int circ;
    circ = int'(ldpc_sched_hd_circ);
    if (circ != out_beats * DEC_CPC)
      fail($sformatf("hard-decision beat %0d has index %0d", out_beats, circ));
    for (int d = 0; d < DEC_CPC; d++) begin
      if (circ + d < PAYLOAD_CIRCS) capture_hd[circ+d] = ldpc_sched_hd[d];
      else if (ldpc_sched_hd[d] != '0) fail($sformatf("circulant %0d decided nonzero", circ + d));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      if (ldpc_sched_busy || ldpc_ilv_load_req || ldpc_sched_done
          || ldpc_ilv_export_valid || ldpc_sched_hd_valid) begin
        fail("an output is active in reset");
      end
      req_prev  <= 1'b0;
      busy_prev <= 1'b0;
    end else begin
      req_prev  <= ldpc_ilv_load_req;
      busy_prev <= ldpc_sched_busy;

      if (sched_ldpc_start && t_start < 0) t_start = cycle;
      if (sched_ldpc_abort) t_abort = cycle;

      // Load request and beats
      if (ldpc_ilv_load_req && !req_prev) begin
        if (t_req_rise >= 0) fail("load request rose twice");
        t_req_rise = cycle;
      end
      if (!ldpc_ilv_load_req && req_prev && t_req_fall < 0) t_req_fall = cycle;
      if (ldpc_ilv_load_req && ilv_ldpc_load_valid) begin
        beats_loaded++;
        t_last_beat = cycle;
      end

      // Busy
      if (ldpc_sched_busy && !busy_prev && t_start >= 0) t_busy_rise = cycle;
      if (!ldpc_sched_busy && busy_prev && t_busy_fall < 0) t_busy_fall = cycle;

      // Nothing comes out after an abort
      if (t_abort >= 0 && cycle > t_abort && round_active) begin
        if (ldpc_ilv_load_req) fail("load request after abort");
        if (ldpc_ilv_export_valid || ldpc_sched_hd_valid) fail("output beat after abort");
        if (ldpc_sched_done) fail("done after abort");
      end

      // Output beats follow each other without a gap
      if (ldpc_ilv_export_valid || ldpc_sched_hd_valid) begin
        if (t_first_valid < 0) t_first_valid = cycle;
      end else if (t_first_valid >= 0 && t_done < 0 && t_abort < 0 && !out_gap
                   && out_beats < (round_converged != 0 ? HD_BEATS : LOAD_BEATS)) begin
        fail($sformatf("no output beat valid after %0d beats", out_beats));
        out_gap = 1;
      end

      // Export stream
      if (ldpc_ilv_export_valid) begin
        if (!round_active) fail("export beat outside a round");
        if (export_held && (ldpc_ilv_export_circ != held_circ
            || ldpc_ilv_export_llr != held_llr)) begin
          fail("export beat changed while ready was low");
        end
        if (round_converged != 0 && round_abort == ABORT_NONE && !wrong_stream) begin
          fail("export beat in a round that converges in the model");
          wrong_stream = 1;
        end
        if (ilv_ldpc_export_ready) begin
          t_last_out = cycle;
          take_export_beat();
          out_beats++;
        end
        export_held = !ilv_ldpc_export_ready;
        held_circ = ldpc_ilv_export_circ;
        held_llr = ldpc_ilv_export_llr;
      end else begin
        if (export_held && t_abort < 0) fail("export valid dropped before ready");
        export_held = 0;
      end

      // Hard-decision stream
      if (ldpc_sched_hd_valid) begin
        if (!round_active) fail("hard-decision beat outside a round");
        if (hd_held && (ldpc_sched_hd_circ != held_circ || ldpc_sched_hd != held_hd)) begin
          fail("hard-decision beat changed while ready was low");
        end
        if (round_converged != 1 && round_abort == ABORT_NONE && !wrong_stream) begin
          fail("hard-decision beat in a round that fails in the model");
          wrong_stream = 1;
        end
        if (sched_ldpc_hd_ready) begin
          t_last_out = cycle;
          take_hd_beat();
          out_beats++;
        end
        hd_held   = !sched_ldpc_hd_ready;
        held_circ = ldpc_sched_hd_circ;
        held_hd   = ldpc_sched_hd;
      end else begin
        if (hd_held && t_abort < 0) fail("hard-decision valid dropped before ready");
        hd_held = 0;
      end

      // Done
      if (ldpc_sched_done) begin
        if (!round_active) fail("done outside a round");
        done_count++;
        if (done_count == 1) begin
          t_done = cycle;
          seen_converged = ldpc_sched_converged;
          seen_iters = int'(ldpc_sched_iters);
        end
      end
    end
  end

  // Export and hard-decision ready
  always @(negedge clk) begin
    if (round_ready == READY_HIGH) begin
      ilv_ldpc_export_ready <= 1'b1;
      sched_ldpc_hd_ready   <= 1'b1;
    end else if (round_ready == READY_HALF) begin
      ilv_ldpc_export_ready <= 1'($urandom_range(0, 1));
      sched_ldpc_hd_ready   <= 1'($urandom_range(0, 1));
    end else begin
      ilv_ldpc_export_ready <= ($urandom_range(0, 7) != 0);
      sched_ldpc_hd_ready   <= ($urandom_range(0, 7) != 0);
    end
  end

  // Driver
  // With stray_beats the driver also sends the protocol errors that the decoder
  // must ignore, so that run needs the checker left out.
  task automatic idle_beat();
    if (stray_beats && !ldpc_ilv_load_req && $urandom_range(0, 3) == 0) begin
      ilv_ldpc_load_valid = 1'b1;
      ilv_ldpc_load_circ  = 8'($urandom_range(0, LOAD_BEATS - 1) * DEC_CPC);
      for (int d = 0; d < DEC_CPC; d++) begin
        for (int i = 0; i < CIRC; i++) ilv_ldpc_load_llr[d][i] = LLR_W'($urandom);
      end
    end else begin
      ilv_ldpc_load_valid = 1'b0;
    end
  endtask

  task automatic next_cycle();
    @(negedge clk);
    idle_beat();
    sched_ldpc_start = 1'b0;
    if (stray_beats && ldpc_sched_busy && $urandom_range(0, 15) == 0) begin
      sched_ldpc_start = 1'b1;
      sched_ldpc_local_iters = 3'($urandom);
    end
  endtask

  task automatic read_round_files(int number);
    string name;
    int fd;
    if ((round_flags & FLAG_ZERO_INPUT) != 0) begin
      for (int c = 0; c < CODE_COLS; c++) llr_rows[c] = '0;
      return;
    end
    name = $sformatf("%s/llr_%02d.hex", case_dir, int'(meta_words[number*META_WORDS]));
    fd   = $fopen(name, "r");
    if (fd == 0) $fatal(1, "cannot open %s", name);
    $fclose(fd);
    $readmemh(name, llr_rows);
  endtask

  task automatic write_captures(int number);
    int fd;
    fd = $fopen($sformatf("%s/status.txt", out_dir), "a");
    $fwrite(fd, "%0d %0d %0d %0d %0d\n", number, t_abort >= 0 ? 1 : 0, done_count > 0 ? 1 : 0,
            seen_converged, seen_iters);
    $fclose(fd);
    if (round_abort != ABORT_NONE || done_count == 0) return;
    if (seen_converged) begin
      fd = $fopen($sformatf("%s/cap_hd_%02d.hex", out_dir, number), "w");
      for (int c = 0; c < PAYLOAD_CIRCS; c++) $fwrite(fd, "%h\n", capture_hd[c]);
    end else begin
      fd = $fopen($sformatf("%s/cap_ext_%02d.hex", out_dir, number), "w");
      for (int c = 0; c < CODE_COLS; c++) $fwrite(fd, "%h\n", capture_ext[c]);
    end
    $fclose(fd);
  endtask

  task automatic load_beats(output bit stopped);
    int order[LOAD_BEATS];
    int sent;
    int circ;
    for (int b = 0; b < LOAD_BEATS; b++) order[b] = b;
    order.shuffle();
    stopped = 0;
    sent = 0;
    while (sent < LOAD_BEATS) begin
      @(negedge clk);
      if (!ldpc_ilv_load_req || $urandom_range(0, 3) == 0) begin
        idle_beat();
        if ((cycle - t_start > 200 && sent == 0) || t_req_fall >= 0) begin
          fail($sformatf("load request low with %0d beats sent", sent));
          stopped = 1;
          return;
        end
        continue;
      end
      if (round_abort == ABORT_LOAD && sent == round_abort_at) begin
        ilv_ldpc_load_valid = 1'b0;
        sched_ldpc_abort = 1'b1;
        @(negedge clk);
        sched_ldpc_abort = 1'b0;
        idle_beat();
        stopped = 1;
        return;
      end
      circ = order[sent] * DEC_CPC;
      ilv_ldpc_load_valid = 1'b1;
      ilv_ldpc_load_circ = 8'(circ);
      for (int d = 0; d < DEC_CPC; d++) ilv_ldpc_load_llr[d] = llr_rows[circ+d];
      sent++;
    end
  endtask

  function automatic bit abort_due();
    if (t_abort >= 0) return 0;
    if (round_abort == ABORT_ITERATING) return cycle - t_last_beat >= round_abort_at;
    if (round_abort == ABORT_OUTPUT) return out_beats >= round_abort_at;
    return 0;
  endfunction

  task automatic pulse_reset();
    t_abort = cycle;
    rst_n = 1'b0;
    sched_ldpc_start = 1'b0;
    repeat (3) @(negedge clk);
    ilv_ldpc_load_valid = 1'b0;
    rst_n = 1'b1;
    start_right_away = 1;
  endtask

  function automatic string outcome_text();
    if (seen_converged) return "converged";
    return "failed";
  endfunction

  function automatic string ready_text();
    if (round_ready == READY_HIGH) return "";
    return " (backpressure)";
  endfunction

  // Cycle counts, all from the last load beat
  function automatic int first_output_cycle();
    int iteration;
    iteration = CODE_ROWS * issue_cycles;
    if (seen_converged && seen_iters < round_limit) begin
      return t_last_beat + iteration * seen_iters + 2 * issue_cycles + 21;
    end
    return t_last_beat + iteration * round_limit + issue_cycles + 14;
  endfunction

  task automatic check_timing(int number);
    int first_output;
    if (t_req_rise != t_start + 1)
      fail($sformatf("load request rose %0d cycles after start", t_req_rise - t_start));
    if (t_busy_rise != t_start + 1)
      fail($sformatf("busy rose %0d cycles after start", t_busy_rise - t_start));

    if (round_abort != ABORT_NONE) begin
      if (t_busy_fall < 0 || t_busy_fall - t_abort > issue_cycles + ABORT_DRAIN) begin
        fail($sformatf(
             "busy fell %0d cycles after abort, limit %0d",
             t_busy_fall - t_abort,
             issue_cycles + ABORT_DRAIN
             ));
      end
      $display("round %2d: aborted (mode %0d), busy low %0d cycles later", number, round_abort,
               t_busy_fall - t_abort);
      return;
    end

    if (beats_loaded != LOAD_BEATS) fail($sformatf("%0d load beats taken", beats_loaded));
    if (t_req_fall != t_last_beat + 1)
      fail($sformatf("load request fell %0d cycles after the last beat", t_req_fall - t_last_beat));
    if (t_busy_fall != t_done)
      fail($sformatf("busy fell %0d cycles after done", t_busy_fall - t_done));
    if (out_beats != (seen_converged ? HD_BEATS : LOAD_BEATS))
      fail($sformatf("%0d output beats before done", out_beats));

    // Ready only delays what follows the first beat, so the first valid cycle
    // is exact in every ready mode.
    first_output = first_output_cycle();
    if (t_first_valid != first_output) begin
      fail($sformatf(
           "first output beat valid %0d cycles after the last load beat, document %0d",
           t_first_valid - t_last_beat,
           first_output - t_last_beat
           ));
    end
    if (t_done != t_last_out + 2)
      fail($sformatf("done %0d cycles after the last output beat", t_done - t_last_out));
    $write("round %2d: %0s in %0d of %0d, load %0d cycles, ", number, outcome_text(), seen_iters,
           round_limit, t_req_fall - t_req_rise);
    $display("last load beat to first output %0d (document %0d), to done %0d%0s",
             t_first_valid - t_last_beat, first_output - t_last_beat, t_done - t_last_beat,
             ready_text());
    if (round_ready == READY_HIGH) timing_rounds++;
  endtask

  task automatic run_round(int number);
    bit stopped;
    bit chain_next;
    int wait_cycles;
    round_number = number;
    round_abort = int'(meta_words[number*META_WORDS+2]);
    round_abort_at = int'(meta_words[number*META_WORDS+3]);
    round_converged = int'(meta_words[number*META_WORDS+5]);
    round_iters = int'(meta_words[number*META_WORDS+6]);
    round_flags = int'(meta_words[number*META_WORDS+7]);
    round_limit = int'(meta_words[number*META_WORDS+1]);
    if (round_limit < 1 || round_limit > MAX_ITERS) round_limit = MAX_ITERS;
    chain_next = 0;
    if (number + 1 < rounds) begin
      chain_next = (meta_words[(number+1)*META_WORDS+7] & FLAG_START_IN_DONE) != 0;
    end
    read_round_files(number);
    reset_round_records();

    if (start_taken) begin
      // The start went in with the done of the round before
      t_start = start_cycle;
      round_ready = int'(meta_words[number*META_WORDS+4]);
      round_active = 1;
      start_taken = 0;
    end else begin
      // After a reset the round starts in the first cycle out of reset
      if (!start_right_away) begin
        repeat ($urandom_range(0, 4)) next_cycle();
        @(negedge clk);
      end
      start_right_away = 0;
      round_ready = int'(meta_words[number*META_WORDS+4]);
      round_active = 1;
      sched_ldpc_start = 1'b1;
      sched_ldpc_local_iters = 3'(meta_words[number*META_WORDS+1]);
      idle_beat();
      @(negedge clk);
      sched_ldpc_start = 1'b0;
      sched_ldpc_local_iters = 3'($urandom);
      idle_beat();
    end

    load_beats(stopped);
    if (!stopped) next_cycle();

    // Iterations and output, with the planned abort or reset
    wait_cycles = 0;
    while (!(t_done >= 0 || (t_busy_fall >= 0 && (t_abort >= 0 || !stopped)))) begin
      if (abort_due()) begin
        sched_ldpc_start = 1'b0;
        sched_ldpc_abort = 1'b1;
        @(negedge clk);
        sched_ldpc_abort = 1'b0;
        idle_beat();
        continue;
      end
      if (round_abort == ABORT_RESET && cycle - t_last_beat >= round_abort_at) begin
        pulse_reset();
        resets_done++;
        $display("round %2d: reset %0d cycles after the last load beat", number, round_abort_at);
        write_captures(number);
        round_active = 0;
        return;
      end
      next_cycle();
      wait_cycles++;

      // Start the next round in the cycle in which done is asserted
      if (chain_next && ldpc_sched_done) begin
        sched_ldpc_start = 1'b1;
        sched_ldpc_local_iters = 3'(meta_words[(number+1)*META_WORDS+1]);
        start_cycle = cycle;
        start_taken = 1;
        back_to_back++;
        @(negedge clk);
        sched_ldpc_start = 1'b0;
        sched_ldpc_local_iters = 3'($urandom);
        idle_beat();
      end

      if (wait_cycles > ROUND_WATCHDOG) begin
        fail("watchdog: the round did not end");
        $display("TEST FAILED");
        $fatal(1, "decoder hang");
      end
    end
    if (!start_taken) begin
      if (t_done >= 0) repeat (3) next_cycle();
      else next_cycle();
    end

    // Results
    if (round_abort != ABORT_NONE) begin
      if (done_count != 0) fail("done in an aborted round");
      if (t_abort < 0) fail("the round ended before its planned abort");
      aborts_done++;
    end else begin
      compared++;
      if (done_count != 1) fail($sformatf("done pulsed %0d times", done_count));
      if (int'(seen_converged) != round_converged || seen_iters != round_iters) begin
        fail($sformatf(
             "converged %0d in %0d iterations, model %0d in %0d",
             seen_converged,
             seen_iters,
             round_converged,
             round_iters
             ));
      end
    end
    check_timing(number);
    write_captures(number);
    round_active = 0;
  endtask

  // Sequence
  initial begin
    int error_mark;
    rst_n = 1'b0;
    sched_ldpc_start = 1'b0;
    sched_ldpc_local_iters = '0;
    sched_ldpc_abort = 1'b0;
    ilv_ldpc_load_valid = 1'b0;
    ilv_ldpc_load_circ = '0;
    ilv_ldpc_load_llr = '0;
    round_ready = READY_HIGH;
    round_active = 0;
    start_right_away = 0;
    start_taken = 0;
    round_number = -1;
    round_abort = ABORT_NONE;
    errors = 0;
    compared = 0;
    round_mismatches = 0;
    aborts_done = 0;
    resets_done = 0;
    timing_rounds = 0;
    back_to_back = 0;
    reset_round_records();

    if (!$value$plusargs("case_dir=%s", case_dir)) $fatal(1, "no +case_dir=");
    if (!$value$plusargs("out_dir=%s", out_dir)) $fatal(1, "no +out_dir=");
    if (!$value$plusargs("stray_beats=%d", stray_beats)) stray_beats = 0;
    $readmemh({case_dir, "/config.hex"}, config_words);
    if (config_words[0] !== LLR_W) $fatal(1, "cases in %s are not for LLR_W %0d", case_dir, LLR_W);
    rounds = int'(config_words[1]);
    if (rounds < 1 || rounds > MAX_ROUNDS) $fatal(1, "%0d rounds", rounds);
    issue_cycles = int'(DEC_CPC == 1 ? config_words[2] : config_words[3]);
    $readmemh({case_dir, "/meta.hex"}, meta_words, 0, rounds * META_WORDS - 1);
    begin
      int fd;
      fd = $fopen({out_dir, "/status.txt"}, "w");
      if (fd == 0) $fatal(1, "cannot write to %s", out_dir);
      $fclose(fd);
    end
    $display("LLR_W %0d, DEC_CPC %0d, %0d rounds from %s, T_L %0d", LLR_W, DEC_CPC, rounds,
             case_dir, issue_cycles);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) next_cycle();

    for (int number = 0; number < rounds; number++) begin
      error_mark = errors;
      run_round(number);
      if (errors != error_mark) round_mismatches++;
    end

    // An abort while idle changes nothing
    @(negedge clk);
    sched_ldpc_abort = 1'b1;
    @(negedge clk);
    sched_ldpc_abort = 1'b0;
    repeat (4) begin
      @(negedge clk);
      if (ldpc_sched_busy) fail("busy after an abort while idle");
    end

    $write("LLR_W %0d DEC_CPC %0d: %0d rounds run to done, %0d with errors, ", LLR_W, DEC_CPC,
           compared, round_mismatches);
    $display("%0d aborts, %0d resets, %0d starts in a done cycle, %0d rounds timed with ready high",
             aborts_done, resets_done, back_to_back, timing_rounds);
    $display("Output values are compared with the model by ldpc_case.py check");
    if (errors == 0 && compared > 0 && timing_rounds > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%0d errors", errors);
    end
    $finish;
  end

endmodule
