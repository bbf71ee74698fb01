// Bring-up testbench of the LDPC decoder on random codewords
module tb_ldpc;
  import kr_pkg::*;
  import kr_code_pkg::*;

  parameter int unsigned LLR_W = 6;
  parameter int unsigned DEC_CPC = 2;

  localparam int unsigned WORDS = CODE_CIRCS / DEC_CPC;
  localparam int LLR_MAX = (1 << (LLR_W - 1)) - 1;
  localparam int unsigned WATCHDOG_CYCLES = 20000;

  logic                                         clk;
  logic                                         rst_n;
  logic                                         sched_ldpc_start;
  logic [        2:0]                           sched_ldpc_local_iters;
  logic                                         sched_ldpc_abort;
  logic                                         ldpc_sched_busy;
  logic                                         ldpc_sched_done;
  logic                                         ldpc_sched_converged;
  logic [        2:0]                           ldpc_sched_iters;
  logic                                         ldpc_ilv_load_req;
  logic                                         ilv_ldpc_load_valid;
  logic [        7:0]                           ilv_ldpc_load_circ;
  logic [DEC_CPC-1:0][CIRC_BITS-1:0][LLR_W-1:0] ilv_ldpc_load_llr;
  logic                                         ldpc_ilv_export_valid;
  logic [        7:0]                           ldpc_ilv_export_circ;
  logic [DEC_CPC-1:0][CIRC_BITS-1:0][LLR_W-1:0] ldpc_ilv_export_llr;
  logic                                         ilv_ldpc_export_ready;
  logic                                         ldpc_sched_hd_valid;
  logic [        7:0]                           ldpc_sched_hd_circ;
  logic [DEC_CPC-1:0][CIRC_BITS-1:0]            ldpc_sched_hd;
  logic                                         sched_ldpc_hd_ready;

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

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Codeword and channel LLRs of the current case
  logic   [CIRC_BITS-1:0] code             [CODE_CIRCS];
  int                     llr              [CODE_CIRCS] [CIRC_BITS];
  int                     errors;
  longint                 cycle;
  longint                 start_cycle;
  longint                 load_end_cycle;
  longint                 first_out_cycle;
  longint                 done_cycle;
  longint                 last_load_cycle;
  longint                 done_seen_cycle;
  int                     out_beats;
  int                     hd_mismatches;
  int                     export_zero_fail;
  logic                   random_ready;

  always @(posedge clk) cycle <= cycle + 1;

  // Working copy of the base matrix, far quicker to elaborate than the package constant
  shortint shifts[CODE_ROWS][CODE_COLS];

  // Parity check bit (row, offset) of a word
  function automatic logic check_bit(int row, int offset);
    logic parity;
    parity = 1'b0;
    for (int col = 0; col < int'(CODE_COLS); col++) begin
      if (shifts[row][col] >= 0) begin
        parity ^= code[col][(offset+int'(shifts[row][col]))%int'(CIRC_BITS)];
      end
    end
    return parity;
  endfunction

  // Random info part, then the parity down the dual diagonal: circulant 172
  // is the sum of every row's info syndrome, and 173 + k closes row k.
  task automatic make_codeword();
    logic [CIRC_BITS-1:0] syndrome[CODE_ROWS];
    int                   bad;
    for (int col = 0; col < int'(CODE_CIRCS); col++) begin
      for (int offset = 0; offset < int'(CIRC_BITS); offset++) begin
        code[col][offset] = (col < int'(PAYLOAD_CIRCS)) ? 1'($urandom) : 1'b0;
      end
    end
    for (int row = 0; row < int'(CODE_ROWS); row++) begin
      for (int offset = 0; offset < int'(CIRC_BITS); offset++) begin
        syndrome[row][offset] = check_bit(row, offset);
      end
    end
    for (int row = 0; row < int'(CODE_ROWS); row++) begin
      code[INFO_CIRCS] ^= syndrome[row];
    end
    for (int row = 0; row < int'(CODE_ROWS) - 1; row++) begin
      for (int offset = 0; offset < int'(CIRC_BITS); offset++) begin
        code[INFO_CIRCS+1+row][offset] = check_bit(row, offset);
      end
    end
    bad = 0;
    for (int row = 0; row < int'(CODE_ROWS); row++) begin
      for (int offset = 0; offset < int'(CIRC_BITS); offset++) begin
        bad += int'(check_bit(row, offset));
      end
    end
    if (bad != 0) begin
      $fatal(1, "testbench encoder gave %0d unsatisfied checks", bad);
    end
  endtask

  // Channel LLRs: correct sign with a random magnitude from strong_min up, and
  // a given number of weak wrong-sign bits. The shortened circulant gets
  // garbage, which the decoder must ignore.
  task automatic make_llrs(int flips, int weak_max, int strong_min = 1);
    for (int col = 0; col < int'(CODE_CIRCS); col++) begin
      for (int offset = 0; offset < int'(CIRC_BITS); offset++) begin
        int magnitude;
        magnitude = strong_min + int'($urandom_range(LLR_MAX - strong_min));
        llr[col][offset] = code[col][offset] ? -magnitude : magnitude;
        if (col == int'(SHORT_CIRC)) begin
          llr[col][offset] = int'($urandom_range(2 * LLR_MAX + 1)) - LLR_MAX - 1;
        end
      end
    end
    for (int flip = 0; flip < flips; flip++) begin
      int col;
      int offset;
      int magnitude;
      col = int'($urandom_range(CODE_CIRCS - 1));
      if (col == int'(SHORT_CIRC)) begin
        col = 0;
      end
      offset = int'($urandom_range(CIRC_BITS - 1));
      magnitude = 1 + int'($urandom_range(weak_max - 1));
      llr[col][offset] = code[col][offset] ? magnitude : -magnitude;
    end
  endtask

  // Load stream, with random gaps when asked. Each signal gets one
  // nonblocking write per time step, because Verilator keeps only the first
  // of several from one process.
  task automatic send_load(bit gaps);
    logic [DEC_CPC-1:0][CIRC_BITS-1:0][LLR_W-1:0] word;
    wait (ldpc_ilv_load_req);
    for (int beat = 0; beat < int'(WORDS); beat++) begin
      for (int slot = 0; slot < int'(DEC_CPC); slot++) begin
        for (int offset = 0; offset < int'(CIRC_BITS); offset++) begin
          word[slot][offset] = LLR_W'(llr[beat*int'(DEC_CPC)+slot][offset]);
        end
      end
      while (gaps && $urandom_range(
          3
      ) == 0) begin
        ilv_ldpc_load_valid <= 1'b0;
        @(posedge clk);
      end
      ilv_ldpc_load_valid <= 1'b1;
      ilv_ldpc_load_circ  <= 8'(beat * int'(DEC_CPC));
      ilv_ldpc_load_llr   <= word;
      @(posedge clk);
    end
    ilv_ldpc_load_valid <= 1'b0;
    load_end_cycle = cycle;
  endtask

  // Output streams: hard decisions against the codeword, extrinsic beats
  // counted and checked for order and for the shortened circulant.
  always @(posedge clk) begin
    if (ilv_ldpc_load_valid && ldpc_ilv_load_req) begin
      last_load_cycle = cycle;
    end
    if (ldpc_sched_done) begin
      done_seen_cycle = cycle;
    end
    sched_ldpc_hd_ready   <= random_ready ? 1'($urandom) : 1'b1;
    ilv_ldpc_export_ready <= random_ready ? 1'($urandom) : 1'b1;
    if (ldpc_sched_hd_valid && sched_ldpc_hd_ready) begin
      if (out_beats == 0) first_out_cycle = cycle;
      if (int'(ldpc_sched_hd_circ) != out_beats * int'(DEC_CPC)) begin
        $error("hard-decision beat %0d carries index %0d", out_beats, ldpc_sched_hd_circ);
      end
      for (int slot = 0; slot < int'(DEC_CPC); slot++) begin
        int col;
        col = int'(ldpc_sched_hd_circ) + slot;
        if (col < int'(PAYLOAD_CIRCS) && ldpc_sched_hd[slot] != code[col]) begin
          hd_mismatches++;
        end
        if (col >= int'(PAYLOAD_CIRCS) && ldpc_sched_hd[slot] != '0) begin
          $error("hard decisions of circulant %0d are not zero", col);
        end
      end
      out_beats++;
    end
    if (ldpc_ilv_export_valid && ilv_ldpc_export_ready) begin
      if (out_beats == 0) first_out_cycle = cycle;
      if (int'(ldpc_ilv_export_circ) != out_beats * int'(DEC_CPC)) begin
        $error("export beat %0d carries index %0d", out_beats, ldpc_ilv_export_circ);
      end
      for (int slot = 0; slot < int'(DEC_CPC); slot++) begin
        if (int'(ldpc_ilv_export_circ) + slot == int'(SHORT_CIRC) &&
            ldpc_ilv_export_llr[slot] != '0) begin
          export_zero_fail++;
        end
      end
      out_beats++;
    end
  end

  // One round; returns when done is seen or the abort has drained
  task automatic run_round(int iters, bit gaps, int abort_after, output bit converged,
                           output int iters_used, input bit start_now = 1'b0);
    int waited;
    out_beats = 0;
    hd_mismatches = 0;
    export_zero_fail = 0;
    if (!start_now) begin
      @(posedge clk);
    end
    sched_ldpc_start       <= 1'b1;
    sched_ldpc_local_iters <= 3'(iters);
    start_cycle = cycle;
    @(posedge clk);
    sched_ldpc_start <= 1'b0;
    fork
      send_load(gaps);
    join_none
    waited = 0;
    while (!ldpc_sched_done) begin
      @(posedge clk);
      waited++;
      if (abort_after > 0 && waited == abort_after) begin
        sched_ldpc_abort <= 1'b1;
        @(posedge clk);
        sched_ldpc_abort <= 1'b0;
        disable fork;
        ilv_ldpc_load_valid <= 1'b0;
        waited = 0;
        while (ldpc_sched_busy) begin
          @(posedge clk);
          waited++;
          if (ldpc_sched_done) begin
            $error("abort: done asserted for an aborted round");
            errors++;
          end
        end
        $display("abort: busy fell %0d cycles after the abort", waited);
        converged  = 1'b0;
        iters_used = 0;
        return;
      end
      if (waited > int'(WATCHDOG_CYCLES)) begin
        $fatal(1, "watchdog: no done after %0d cycles", waited);
      end
    end
    done_cycle = cycle;
    converged  = ldpc_sched_converged;
    iters_used = int'(ldpc_sched_iters);
    @(posedge clk);
  endtask

  // Reset in the middle of a round; the next round starts in the first cycle
  // after the reset ends
  task automatic reset_in_round(int after);
    @(posedge clk);
    sched_ldpc_start       <= 1'b1;
    sched_ldpc_local_iters <= 3'd4;
    @(posedge clk);
    sched_ldpc_start <= 1'b0;
    fork
      send_load(1'b0);
    join_none
    repeat (after) @(posedge clk);
    rst_n <= 1'b0;
    disable fork;
    ilv_ldpc_load_valid <= 1'b0;
    repeat (3) @(posedge clk);
    if (ldpc_sched_busy || ldpc_ilv_load_req || ldpc_sched_hd_valid || ldpc_ilv_export_valid) begin
      $error("reset: decoder outputs active in reset");
      errors++;
    end
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic expect_hd(string name, int max_iters, int expected_iters, bit start_now = 1'b0);
    bit converged;
    int iters_used;
    run_round(max_iters, 1'b0, 0, converged, iters_used, start_now);
    if (expected_iters > 0 && iters_used != expected_iters) begin
      $error("%s: expected %0d iterations, got %0d", name, expected_iters, iters_used);
      errors++;
    end
    if (!converged) begin
      $error("%s: round did not converge in %0d iterations", name, iters_used);
      errors++;
    end else if (hd_mismatches != 0 || out_beats != (int'(PAYLOAD_CIRCS) + int'(DEC_CPC) - 1) /
                 int'(DEC_CPC)) begin
      $error("%s: %0d hard-decision words differ, %0d beats", name, hd_mismatches, out_beats);
      errors++;
    end else begin
      $display("%s: converged after %0d iterations, hard decisions match", name, iters_used);
    end
    $display("%s: load %0d cycles, start to first output %0d, start to done %0d", name,
             load_end_cycle - start_cycle, first_out_cycle - start_cycle, done_cycle - start_cycle);
    $display("%s: last load beat to done %0d cycles", name, done_seen_cycle - last_load_cycle);
  endtask

  initial begin
    bit converged;
    int iters_used;
    longint one_iter_cycles;
    longint two_iter_cycles;
    shifts = BASE_SHIFT;
    cycle = 0;
    errors = 0;
    random_ready = 1'b0;
    rst_n = 1'b0;
    sched_ldpc_start = 1'b0;
    sched_ldpc_local_iters = 3'd0;
    sched_ldpc_abort = 1'b0;
    ilv_ldpc_load_valid = 1'b0;
    ilv_ldpc_load_circ = '0;
    ilv_ldpc_load_llr = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Noiseless codeword: one iteration
    make_codeword();
    make_llrs(0, 1);
    expect_hd("noiseless", 4, 1);

    // Weak errors: the decoder must correct them. Correct bits start at
    // magnitude 2, because a magnitude of 1 sends no check message after the
    // rounded-down normalization. At LLR_W 5 one bit in 15 would draw it, most
    // checks would start with a zero minimum, and the model then needs five or
    // six iterations. The exact tests keep that draw.
    make_codeword();
    make_llrs(150, 3, 2);
    random_ready = 1'b1;
    expect_hd("weak errors", 4, 0);
    random_ready = 1'b0;

    // Abort in mid-iteration, then a fresh round on the same word
    run_round(4, 1'b1, 300, converged, iters_used);
    if (ldpc_sched_busy) begin
      $error("abort: still busy");
      errors++;
    end
    expect_hd("after abort", 4, 0);

    // Abort during the load
    run_round(4, 1'b1, 30, converged, iters_used);
    expect_hd("after load abort", 4, 0);

    // Reset during an iteration, then a round from the first cycle after it
    reset_in_round(400);
    expect_hd("after reset", 4, 0, 1'b1);

    // Too many errors: the round fails and exports
    make_codeword();
    make_llrs(9000, LLR_MAX);
    run_round(1, 1'b0, 0, converged, iters_used);
    one_iter_cycles = done_cycle - start_cycle;
    $display("failing word: 1 iteration, last load beat to done %0d",
             done_seen_cycle - last_load_cycle);
    if (converged || iters_used != 1 || out_beats != int'(WORDS) || export_zero_fail != 0) begin
      $error("failing word, 1 iteration: converged %0b iters %0d beats %0d", converged, iters_used,
             out_beats);
      errors++;
    end
    $display("failing word: export of %0d beats took %0d cycles from its first beat", out_beats,
             done_cycle - first_out_cycle);

    // Abort in the middle of the export, then the whole export again
    random_ready = 1'b1;
    run_round(1, 1'b0, int'(first_out_cycle - start_cycle) + 20, converged, iters_used);
    random_ready = 1'b0;
    if (out_beats == 0 || out_beats >= int'(WORDS)) begin
      $error("export abort: %0d beats before the abort", out_beats);
      errors++;
    end
    run_round(1, 1'b0, 0, converged, iters_used);
    if (converged || out_beats != int'(WORDS) || export_zero_fail != 0) begin
      $error("export after abort: converged %0b beats %0d", converged, out_beats);
      errors++;
    end
    run_round(2, 1'b0, 0, converged, iters_used);
    two_iter_cycles = done_cycle - start_cycle;
    run_round(4, 1'b0, 0, converged, iters_used);
    if (converged || iters_used != 4 || out_beats != int'(WORDS)) begin
      $error("failing word, 4 iterations: converged %0b iters %0d beats %0d", converged,
             iters_used, out_beats);
      errors++;
    end
    $display("failing word: round of 4 iterations %0d cycles, last load beat to done %0d",
             done_cycle - start_cycle, done_seen_cycle - last_load_cycle);
    random_ready = 1'b1;
    run_round(3, 1'b1, 0, converged, iters_used);
    random_ready = 1'b0;
    if (converged || iters_used != 3 || out_beats != int'(WORDS) || export_zero_fail != 0) begin
      $error("failing word, 3 iterations, backpressure: converged %0b iters %0d beats %0d",
             converged, iters_used, out_beats);
      errors++;
    end
    $display(
        "failing word: round of 1 iteration %0d cycles, of 2 iterations %0d, one iteration %0d",
        one_iter_cycles, two_iter_cycles, two_iter_cycles - one_iter_cycles);

    if (errors == 0) begin
      $display("PASS tb_ldpc LLR_W=%0d DEC_CPC=%0d", LLR_W, DEC_CPC);
    end else begin
      $error("FAIL tb_ldpc: %0d errors", errors);
    end
    $finish;
  end

endmodule
