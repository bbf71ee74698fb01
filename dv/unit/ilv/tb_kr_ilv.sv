// Bring-up testbench for the interleave buffer
module tb_kr_ilv;
  import kr_pkg::*;
  import kr_code_pkg::*;

  localparam int unsigned LLR_W = 6;
  localparam int unsigned DEC_CPC = 2;
  localparam int LMAX = (1 << (LLR_W - 1)) - 1;
  localparam int unsigned WORDS = RECORD_WORDS;
  localparam int unsigned PAIRS = WORDS / 2;
  localparam int unsigned LOAD_BEATS = CODE_CIRCS / DEC_CPC;
  localparam int DATA_START = BLOCK0_START + READ_LEAD_MAX_BITS + SM1_SEARCH_BITS;
  localparam int SLOT = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1000 clk = !clk;

  logic sched_ilv_rx_start = 1'b0;
  logic [SLOT_W-1:0] sched_ilv_rx_slot = '0;
  logic sched_ilv_gdet_start = 1'b0;
  logic [SLOT_W-1:0] sched_ilv_gdet_slot = '0;
  logic sched_ilv_gdet_abort = 1'b0;
  logic [SLOT_W-1:0] sched_ilv_ldpc_slot = '0;
  logic sched_ilv_ldpc_export = 1'b1;
  logic ilv_sched_rx_done, ilv_sched_gdet_done;
  logic fe_eq_valid = 1'b0;
  logic [LANES-1:0][EQ_W-1:0] fe_eq_sample = '0;
  logic [LANES-1:0] fe_eq_erasure = '0;
  logic ilv_idet_valid, ilv_idet_start;
  logic ilv_idet_ready = 1'b0;
  logic [2*LANES-1:0][EQ_W-1:0] ilv_idet_sample;
  logic [2*LANES-1:0] ilv_idet_erasure;
  logic sync_ilv_valid = 1'b0;
  logic sync_ilv_ready;
  logic [LANES-1:0][LLR_W-1:0] sync_ilv_llr = '0;
  logic [15:0] sync_ilv_index = '0;
  logic sync_ilv_frame_valid = 1'b0;
  mark_e sync_ilv_frame_mark = MARK_NONE;
  logic [15:0] sync_ilv_frame_start = '0;
  logic ilv_gdet_valid, ilv_gdet_start;
  logic ilv_gdet_ready = 1'b0;
  logic [2*LANES-1:0][EQ_W-1:0] ilv_gdet_sample;
  logic [2*LANES-1:0] ilv_gdet_erasure;
  logic [2*LANES-1:0][LLR_W-1:0] ilv_gdet_apriori;
  logic gdet_ilv_valid = 1'b0;
  logic gdet_ilv_ready;
  logic [2*LANES-1:0][LLR_W-1:0] gdet_ilv_llr = '0;
  logic ldpc_ilv_load_req = 1'b0;
  logic ilv_ldpc_load_valid;
  logic [7:0] ilv_ldpc_load_circ;
  logic [DEC_CPC-1:0][CIRC_BITS-1:0][LLR_W-1:0] ilv_ldpc_load_llr;
  logic ldpc_ilv_export_valid = 1'b0;
  logic ilv_ldpc_export_ready;
  logic [7:0] ldpc_ilv_export_circ = '0;
  logic [DEC_CPC-1:0][CIRC_BITS-1:0][LLR_W-1:0] ldpc_ilv_export_llr = '0;

  kr_ilv #(
      .LLR_W  (LLR_W),
      .DEC_CPC(DEC_CPC)
  ) dut (
      .*
  );

  int errors = 0;
  int gdet_in_beats = 0;
  int gdet_out_beats = 0;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $error("watchdog: test did not finish, global pass at %0d beats in and %0d out", gdet_in_beats,
           gdet_out_beats);
    $finish;
  end

  // Reference functions
  function automatic logic [EQ_W-1:0] sample_of(int n);
    return EQ_W'(n * 7 + (n >> 8));
  endfunction

  function automatic logic erased(int n);
    return ((n >= 5003) && (n < 5013)) || (n == 20001) || (n == 37100);
  endfunction

  function automatic int stream_of(int d);
    return (d < 1152) ? DATA_START + d : DATA_START + 24 + d;
  endfunction

  function automatic int framed_of(int d);
    return ((d * 13 + (d >> 5)) % 61) - 30;
  endfunction

  // The second sector of the back-to-back receptions
  function automatic int framed_next_of(int d);
    return ((d * 7 + (d >> 4)) % 53) - 26;
  endfunction

  function automatic int export_of(int c, int o);
    return ((c * 5 + o * 3) % 59) - 29;
  endfunction

  function automatic int global_of(int n);
    return ((n * 3 + 11) % 57) - 28;
  endfunction

  // Media index to (circulant, offset) from the sector format
  function automatic void place(input int d, output int c, output int o);
    int r, p;
    r = d / 195;
    p = d % 195;
    c = (p < 171) ? p : p + 1;
    o = (r + 24 * int'(ILV_SKEW[c])) % 192;
  endfunction

  function automatic int sext(logic [LLR_W-1:0] value);
    return int'($signed(value));
  endfunction

  // Expected slot contents, by circulant and offset
  int expect_llr  [CODE_CIRCS][CIRC_BITS];
  bit expect_known[CODE_CIRCS][CIRC_BITS];

  // Front end: one word per cycle, never stalls. Every port gets one
  // nonblocking write per time step, because Verilator keeps only the first
  // of several from one process.
  task automatic send_samples();
    for (int w = 0; w < WORDS; w++) begin
      logic [LANES-1:0][EQ_W-1:0] word;
      logic [LANES-1:0] flags;
      for (int i = 0; i < LANES; i++) begin
        word[i]  = sample_of(8 * w + i);
        flags[i] = erased(8 * w + i);
      end
      @(posedge clk);
      fe_eq_valid   <= 1'b1;
      fe_eq_sample  <= word;
      fe_eq_erasure <= flags;
    end
    @(posedge clk);
    fe_eq_valid <= 1'b0;
  endtask

  // Inline bank: checks the samples in stream order
  int idet_beats = 0;
  always @(posedge clk) begin
    ilv_idet_ready <= ($urandom_range(0, 3) != 0);
    if (ilv_idet_valid && ilv_idet_ready) begin
      if (ilv_idet_start != (idet_beats % PAIRS == 0)) begin
        $error("inline start flag wrong at beat %0d", idet_beats);
        errors++;
      end
      for (int i = 0; i < 2 * LANES; i++) begin
        int n;
        n = 16 * (idet_beats % PAIRS) + i;
        if ((ilv_idet_sample[i] !== sample_of(n)) || (ilv_idet_erasure[i] !== erased(n))) begin
          $error("inline sample %0d wrong", n);
          errors++;
        end
      end
      idet_beats++;
    end
  end

  // Framer: decision, then 4,680 beats, with gaps unless at full rate
  int framed_first_take;
  int framed_last_take;

  task automatic send_framed(bit next_sector, bit full_rate);
    @(posedge clk);
    sync_ilv_frame_valid <= 1'b1;
    sync_ilv_frame_mark  <= MARK_SM1;
    sync_ilv_frame_start <= 16'(DATA_START);
    @(posedge clk);
    sync_ilv_frame_valid <= 1'b0;
    for (int k = 0; k < MEDIA_BITS / LANES; k++) begin
      logic [LANES-1:0][LLR_W-1:0] beat;
      for (int i = 0; i < LANES; i++) begin
        beat[i] = LLR_W'(next_sector ? framed_next_of(8 * k + i) : framed_of(8 * k + i));
      end
      while (!full_rate && ($urandom_range(
          0, 4
      ) == 0)) begin
        sync_ilv_valid <= 1'b0;
        @(posedge clk);
      end
      sync_ilv_valid <= 1'b1;
      sync_ilv_index <= 16'(8 * k);
      sync_ilv_llr   <= beat;
      @(posedge clk);
      while (!sync_ilv_ready) @(posedge clk);
      if (k == 0) begin
        framed_first_take = cycle;
      end
    end
    framed_last_take = cycle;
    sync_ilv_valid <= 1'b0;
  endtask

  // Expected framed contents of a sector, with erasure injection
  task automatic expect_framed(bit next_sector);
    int c, o;
    for (int k = 0; k < CODE_CIRCS; k++) begin
      for (int b = 0; b < CIRC_BITS; b++) begin
        expect_known[k][b] = 1'b0;
      end
    end
    for (int d = 0; d < MEDIA_BITS; d++) begin
      place(d, c, o);
      expect_llr[c][o] = erased(stream_of(d)) ?
          0 : (next_sector ? framed_next_of(d) : framed_of(d));
      expect_known[c][o] = 1'b1;
    end
  endtask

  // Decoder load, checked against the expected slot contents
  task automatic load_and_check(string what);
    int beats;
    int wrong;
    bit [LOAD_BEATS-1:0] seen;
    beats = 0;
    wrong = 0;
    seen  = '0;
    @(posedge clk);
    ldpc_ilv_load_req <= 1'b1;
    while (beats < LOAD_BEATS) begin
      @(posedge clk);
      if (ilv_ldpc_load_valid) begin
        int c0;
        c0 = int'(ilv_ldpc_load_circ);
        if (seen[c0/DEC_CPC]) begin
          $error("%s: load beat %0d twice", what, c0);
          errors++;
        end
        seen[c0/DEC_CPC] = 1'b1;
        for (int e = 0; e < DEC_CPC; e++) begin
          for (int o = 0; o < CIRC_BITS; o++) begin
            if (expect_known[c0+e][o] && (sext(
                    ilv_ldpc_load_llr[e][o]
                ) != expect_llr[c0+e][o])) begin
              if (wrong < 10) begin
                $error("%s: LLR (%0d, %0d) is %0d, expected %0d", what, c0 + e, o, sext(
                       ilv_ldpc_load_llr[e][o]), expect_llr[c0+e][o]);
              end
              wrong++;
            end
          end
        end
        beats++;
      end
    end
    ldpc_ilv_load_req <= 1'b0;
    repeat (4) begin
      @(posedge clk);
      if (ilv_ldpc_load_valid) begin
        $error("%s: load beat after the last one", what);
        errors++;
      end
    end
    errors += wrong;
    $display("%s: %0d load beats, %0d wrong LLRs", what, beats, wrong);
  endtask

  task automatic export_all();
    for (int k = 0; k < LOAD_BEATS; k++) begin
      logic [DEC_CPC-1:0][CIRC_BITS-1:0][LLR_W-1:0] beat;
      for (int e = 0; e < DEC_CPC; e++) begin
        for (int o = 0; o < CIRC_BITS; o++) begin
          beat[e][o] = LLR_W'(export_of(k * DEC_CPC + e, o));
          expect_llr[k*DEC_CPC+e][o] = export_of(k * DEC_CPC + e, o);
          expect_known[k*DEC_CPC+e][o] = 1'b1;
        end
      end
      ldpc_ilv_export_valid <= 1'b1;
      ldpc_ilv_export_circ  <= 8'(k * DEC_CPC);
      ldpc_ilv_export_llr   <= beat;
      @(posedge clk);
      while (!ilv_ldpc_export_ready) @(posedge clk);
    end
    ldpc_ilv_export_valid <= 1'b0;
  endtask

  // Global bank model: checks a-priori input, answers with new LLRs behind it


  int gdet_apriori_wrong = 0;
  bit gdet_running = 1'b0;
  localparam int LAG = 40;

  function automatic int apriori_of(int n);
    int rel, d, c, o;
    rel = n - DATA_START;
    if ((rel >= 0 && rel < 1152) || (rel >= 1176 && rel < 1176 + 36288)) begin
      d = (rel < 1152) ? rel : rel - 24;
      place(d, c, o);
      return export_of(c, o);
    end
    if (rel >= -24 && rel < 0) return SYNC_MARK1[-1-rel] ? -LMAX : LMAX;
    if (rel >= 1152 && rel < 1176) return SYNC_MARK2[1175-rel] ? -LMAX : LMAX;
    return 0;
  endfunction

  always @(posedge clk) begin
    ilv_gdet_ready <= gdet_running && ($urandom_range(0, 2) != 0);
    if (ilv_gdet_valid && ilv_gdet_ready) begin
      if (ilv_gdet_start != (gdet_in_beats == 0)) begin
        $error("global start flag wrong at beat %0d", gdet_in_beats);
        errors++;
      end
      for (int i = 0; i < 2 * LANES; i++) begin
        int n;
        n = 16 * gdet_in_beats + i;
        if ((ilv_gdet_sample[i] !== sample_of(n)) || (ilv_gdet_erasure[i] !== erased(n))) begin
          $error("global sample %0d wrong", n);
          errors++;
        end
        if (sext(ilv_gdet_apriori[i]) != apriori_of(n)) begin
          if (gdet_apriori_wrong < 10) begin
            $error("a-priori of stream bit %0d is %0d, expected %0d", n, sext(ilv_gdet_apriori[i]),
                   apriori_of(n));
          end
          gdet_apriori_wrong++;
        end
      end
      gdet_in_beats++;
    end
  end

  // The output count is kept in the process that drives the next beat, so
  // the beat number does not depend on the order in which the simulator
  // runs the two processes at an edge
  always @(posedge clk) begin
    logic send;
    if (gdet_ilv_valid && gdet_ilv_ready) begin
      gdet_out_beats++;
    end
    send = gdet_running && (gdet_out_beats < PAIRS) &&
        ((gdet_in_beats > gdet_out_beats + LAG) || (gdet_in_beats == PAIRS)) &&
        ($urandom_range(0, 3) != 0);
    if (!(gdet_ilv_valid && !gdet_ilv_ready)) begin
      int m;
      logic [2*LANES-1:0][LLR_W-1:0] beat;
      m = gdet_out_beats;
      for (int i = 0; i < 2 * LANES; i++) begin
        beat[i] = LLR_W'(global_of(16 * m + i));
      end
      gdet_ilv_valid <= send && (m < PAIRS) &&
          ((gdet_in_beats > m + LAG) || (gdet_in_beats == PAIRS));
      gdet_ilv_llr <= beat;
    end
  end

  initial begin
    int c, o;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Reception
    sched_ilv_rx_start <= 1'b1;
    sched_ilv_rx_slot  <= SLOT_W'(SLOT);
    @(posedge clk);
    sched_ilv_rx_start <= 1'b0;
    fork
      send_samples();
      begin
        repeat (400) @(posedge clk);
        send_framed(1'b0, 1'b0);
      end
    join
    while (!ilv_sched_rx_done) @(posedge clk);
    $display("rx_done at cycle %0d, %0d inline beats", cycle, idet_beats);
    if (idet_beats != PAIRS) begin
      $error("inline bank got %0d beats, expected %0d", idet_beats, PAIRS);
      errors++;
    end

    // Placement and erasure injection
    expect_framed(1'b0);
    sched_ilv_ldpc_slot <= SLOT_W'(SLOT);
    load_and_check("framed");

    // Export and read back
    export_all();
    repeat (3) @(posedge clk);
    load_and_check("export");

    // Global pass
    sched_ilv_gdet_slot  <= SLOT_W'(SLOT);
    sched_ilv_gdet_start <= 1'b1;
    gdet_running = 1'b1;
    @(posedge clk);
    sched_ilv_gdet_start <= 1'b0;
    while (!ilv_sched_gdet_done) @(posedge clk);
    gdet_running = 1'b0;
    $display("gdet_done at cycle %0d, %0d beats in, %0d out, %0d wrong a-priori LLRs", cycle,
             gdet_in_beats, gdet_out_beats, gdet_apriori_wrong);
    errors += gdet_apriori_wrong;
    for (int d = 0; d < MEDIA_BITS; d++) begin
      place(d, c, o);
      expect_llr[c][o] = global_of(stream_of(d));
    end
    load_and_check("global");

    // Two receptions at full rate. The second sector's framed beats follow
    // the first sector's last beat while its last group still drains, and
    // each sector's words must land in its own slot.
    begin
      int first_end;
      int second_start;
      int done_count;
      done_count = 0;
      fork
        begin
          sched_ilv_rx_start <= 1'b1;
          sched_ilv_rx_slot  <= SLOT_W'(0);
          @(posedge clk);
          sched_ilv_rx_start <= 1'b0;
          send_samples();
        end
        begin
          repeat (FULL_RATE_CYCLES) @(posedge clk);
          sched_ilv_rx_start <= 1'b1;
          sched_ilv_rx_slot  <= SLOT_W'(1);
          @(posedge clk);
          sched_ilv_rx_start <= 1'b0;
          send_samples();
        end
        begin
          repeat (600) @(posedge clk);
          send_framed(1'b0, 1'b1);
          first_end = framed_last_take;
          send_framed(1'b1, 1'b1);
          second_start = framed_first_take;
        end
        begin
          while (done_count < 2) begin
            @(posedge clk);
            if (ilv_sched_rx_done) begin
              done_count++;
            end
          end
        end
      join
      $display("back to back: second sector's first framed beat %0d cycles after the first's last",
               second_start - first_end);
      if (second_start - first_end > 8) begin
        $error("second sector waited %0d cycles for the first to end", second_start - first_end);
        errors++;
      end
      expect_framed(1'b0);
      sched_ilv_ldpc_slot <= SLOT_W'(0);
      load_and_check("first of two");
      expect_framed(1'b1);
      sched_ilv_ldpc_slot <= SLOT_W'(1);
      load_and_check("second of two");
    end

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $error("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
