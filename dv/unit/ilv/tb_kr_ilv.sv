// Unit testbench for the interleave buffer
module tb_kr_ilv
  import kr_pkg::*;
  import kr_code_pkg::*;
#(
    parameter int unsigned LLR_W   = 6,
    parameter int unsigned DEC_CPC = 2
);

  localparam int LMAX = (1 << (LLR_W - 1)) - 1;
  localparam int unsigned WORDS = RECORD_WORDS;
  localparam int unsigned PAIRS = WORDS / 2;
  localparam int unsigned GLOBAL_BEATS = (WORDS + 2) / 3;
  localparam int unsigned LOAD_BEATS = CODE_CIRCS / DEC_CPC;
  localparam int DATA_START = BLOCK0_START + READ_LEAD_MAX_BITS + SM1_SEARCH_BITS;
  // The global bank's cores take 256 LLRs every 288 cycles each, 64/3 a
  // cycle with 24 cores, and return each beat this many cycles after its input
  localparam int CORE_CREDIT = 64;
  localparam int BEAT_COST = 3 * GLOBAL_LANES;
  localparam int BANK_LATENCY = 320;
  // Bank models: random stalls, the cores' rate, or always ready with a
  // short latency, which shows the buffer's own rate
  localparam int BANK_RANDOM = 0;
  localparam int BANK_CORES = 1;
  localparam int BANK_FREE = 2;
  localparam int FREE_LATENCY = 8;
  // The reverse fill of a pass reads group 0 (196 circulants) and starts on
  // the next even cycle, and the beats before the data start come ahead of it
  localparam int OVERLAP_GAP_MAX = 220;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1000 clk = !clk;

  logic sched_ilv_rx_start = 1'b0;
  logic [SLOT_W-1:0] sched_ilv_rx_slot = '0;
  logic sched_ilv_gdet_start = 1'b0;
  logic [SLOT_W-1:0] sched_ilv_gdet_slot = '0;
  logic [GLOBAL_PASSES-1:0] sched_ilv_gdet_abort = '0;
  logic [DECODERS-1:0][SLOT_W-1:0] sched_ilv_ldpc_slot = '0;
  logic [DECODERS-1:0] sched_ilv_ldpc_export = '1;
  logic ilv_sched_rx_done;
  logic ilv_sched_gdet_ready;
  logic [GLOBAL_PASSES-1:0] ilv_sched_gdet_done;
  logic fe_eq_valid = 1'b0;
  logic fe_eq_first = 1'b0;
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
  logic [GLOBAL_LANES-1:0][EQ_W-1:0] ilv_gdet_sample;
  logic [GLOBAL_LANES-1:0] ilv_gdet_erasure;
  logic [GLOBAL_LANES-1:0][LLR_W-1:0] ilv_gdet_apriori;
  logic gdet_ilv_valid = 1'b0;
  logic gdet_ilv_ready;
  logic [GLOBAL_LANES-1:0][LLR_W-1:0] gdet_ilv_llr = '0;
  logic [DECODERS-1:0] ldpc_ilv_load_req = '0;
  logic [DECODERS-1:0] ilv_ldpc_load_valid;
  logic [DECODERS-1:0][7:0] ilv_ldpc_load_circ;
  logic [DECODERS-1:0][DEC_CPC-1:0][CIRC_BITS-1:0][LLR_W-1:0] ilv_ldpc_load_llr;
  logic [DECODERS-1:0] ldpc_ilv_export_valid = '0;
  logic [DECODERS-1:0] ilv_ldpc_export_ready;
  logic [DECODERS-1:0][7:0] ldpc_ilv_export_circ = '0;
  logic [DECODERS-1:0][DEC_CPC-1:0][CIRC_BITS-1:0][LLR_W-1:0] ldpc_ilv_export_llr = '0;

  kr_ilv #(
      .LLR_W  (LLR_W),
      .DEC_CPC(DEC_CPC)
  ) dut (
      .*
  );

  int errors = 0;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Global bank model state
  int gdet_mode = BANK_RANDOM;
  int passes_started = 0;
  int in_seq = 0;
  int out_seq = 0;

  // Cycle watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $error("watchdog: test did not finish, %0d global passes started, %0d fed, %0d drained",
           passes_started, in_seq, out_seq);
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

  // Test LLRs span -30 to 30 and are folded into the range of a narrower
  // LLR_W, which leaves them unchanged at 6 and 7 bits
  function automatic int fit(int value);
    return value % (LMAX + 1);
  endfunction

  function automatic int framed_of(int d);
    return fit(((d * 13 + (d >> 5)) % 61) - 30);
  endfunction

  // The second sector of the back-to-back receptions
  function automatic int framed_next_of(int d);
    return fit(((d * 7 + (d >> 4)) % 53) - 26);
  endfunction

  // Decoder extrinsic, different for each decoder and round
  function automatic int export_of(int tag, int c, int o);
    return fit(((c * (5 + 2 * tag) + o * 3 + 7 * tag) % 59) - 29);
  endfunction

  function automatic int global_of(int pass, int n);
    return fit(((n * 3 + 11 + 5 * pass) % 57) - 28);
  endfunction

  // Media index to (circulant, offset), from the sector format's interleave
  // and the package's skew table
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

  // Expected slot contents, by slot, circulant and offset
  int expect_llr  [SLOTS][CODE_CIRCS][CIRC_BITS];
  bit expect_known[SLOTS][CODE_CIRCS][CIRC_BITS];

  // Front end: one word per cycle, never stalls, with the record's first
  // word marked. Words past the record (w >= WORDS) are the rest of a gate
  // held longer than the record. Every port gets one nonblocking write per
  // time step, because Verilator keeps only the first of several from one
  // process.
  task automatic drive_word(input bit valid, input int w);
    logic [LANES-1:0][EQ_W-1:0] word;
    logic [LANES-1:0] flags;
    for (int i = 0; i < LANES; i++) begin
      word[i]  = sample_of(8 * w + i);
      flags[i] = erased(8 * w + i);
    end
    fe_eq_valid   <= valid;
    fe_eq_first   <= valid && (w == 0);
    fe_eq_sample  <= word;
    fe_eq_erasure <= flags;
  endtask

  task automatic send_samples();
    for (int w = 0; w < WORDS; w++) begin
      @(posedge clk);
      drive_word(1'b1, w);
    end
    @(posedge clk);
    drive_word(1'b0, 0);
  endtask

  // Read gates in a row as the front end delivers them. Record k is followed
  // by tails[k] words of its gate and gaps[k] cycles with the gate low, and
  // its start comes FIRST_LEAD cycles before its first word, so the words of
  // the gate before are still arriving at the start.
  localparam int FIRST_LEAD = 11;

  task automatic send_gates(input int slots[], input int tails[], input int gaps[]);
    int first_cycle[$];
    int total;
    total = 0;
    foreach (slots[k]) begin
      first_cycle.push_back(total);
      total += WORDS + tails[k] + gaps[k];
    end
    for (int c = -FIRST_LEAD; c < total; c++) begin
      int k;
      int w;
      bit start;
      k = 0;
      while ((k + 1 < slots.size()) && (c >= first_cycle[k+1])) k++;
      w = c - first_cycle[k];
      @(posedge clk);
      start = 1'b0;
      foreach (slots[r]) begin
        if (c + FIRST_LEAD == first_cycle[r]) begin
          start = 1'b1;
          sched_ilv_rx_slot <= SLOT_W'(slots[r]);
        end
      end
      sched_ilv_rx_start <= start;
      drive_word((c >= 0) && (w < WORDS + tails[k]), w);
    end
    @(posedge clk);
    sched_ilv_rx_start <= 1'b0;
    drive_word(1'b0, 0);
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

  task automatic forget(int slot);
    for (int c = 0; c < CODE_CIRCS; c++) begin
      for (int o = 0; o < CIRC_BITS; o++) begin
        expect_known[slot][c][o] = 1'b0;
      end
    end
  endtask

  // Expected framed contents of a sector, with erasure injection
  task automatic expect_framed(int slot, bit next_sector);
    int c, o;
    forget(slot);
    for (int d = 0; d < MEDIA_BITS; d++) begin
      place(d, c, o);
      expect_llr[slot][c][o] = erased(stream_of(d)) ?
          0 : (next_sector ? framed_next_of(d) : framed_of(d));
      expect_known[slot][c][o] = 1'b1;
    end
  endtask

  // Decoder load of one slot, checked against the expected contents
  task automatic load_and_check(string what, int decoder, int slot);
    int beats;
    int wrong;
    bit [LOAD_BEATS-1:0] seen;
    beats = 0;
    wrong = 0;
    seen  = '0;
    @(posedge clk);
    sched_ilv_ldpc_slot[decoder] <= SLOT_W'(slot);
    @(posedge clk);
    ldpc_ilv_load_req[decoder] <= 1'b1;
    while (beats < LOAD_BEATS) begin
      @(posedge clk);
      if (ilv_ldpc_load_valid[decoder]) begin
        int c0;
        c0 = int'(ilv_ldpc_load_circ[decoder]);
        if (seen[c0/DEC_CPC]) begin
          $error("%s: load beat %0d twice", what, c0);
          errors++;
        end
        seen[c0/DEC_CPC] = 1'b1;
        for (int e = 0; e < DEC_CPC; e++) begin
          for (int o = 0; o < CIRC_BITS; o++) begin
            if (expect_known[slot][c0+e][o] && (sext(
                    ilv_ldpc_load_llr[decoder][e][o]
                ) != expect_llr[slot][c0+e][o])) begin
              if (wrong < 10) begin
                $error("%s: LLR (%0d, %0d) is %0d, expected %0d", what, c0 + e, o, sext(
                       ilv_ldpc_load_llr[decoder][e][o]), expect_llr[slot][c0+e][o]);
              end
              wrong++;
            end
          end
        end
        beats++;
      end
    end
    ldpc_ilv_load_req[decoder] <= 1'b0;
    repeat (4) begin
      @(posedge clk);
      if (ilv_ldpc_load_valid[decoder]) begin
        $error("%s: load beat after the last one", what);
        errors++;
      end
    end
    errors += wrong;
    $display("%s: decoder %0d, slot %0d, %0d load beats, %0d wrong LLRs", what, decoder, slot,
             beats, wrong);
  endtask

  // Receptions ended, counted on the clock edges that follow
  task automatic wait_rx_done(int count);
    int done_count;
    done_count = 0;
    while (done_count < count) begin
      @(posedge clk);
      if (ilv_sched_rx_done) begin
        done_count++;
      end
    end
  endtask

  // Read gates in a row into the given slots, each held its tail of words
  // past the record and followed by its low time, then every record framed,
  // loaded and checked
  task automatic run_gates(string what, int gate_slots[], int gate_tails[], int gate_gaps[]);
    int beats_before;
    beats_before = idet_beats;
    fork
      send_gates(gate_slots, gate_tails, gate_gaps);
      begin
        repeat (600) @(posedge clk);
        foreach (gate_slots[k]) send_framed(1'(k % 2), 1'b1);
      end
      wait_rx_done(gate_slots.size());
    join
    if (idet_beats - beats_before != gate_slots.size() * PAIRS) begin
      $error("gates %s: inline bank got %0d beats, expected %0d", what, idet_beats - beats_before,
             gate_slots.size() * PAIRS);
      errors++;
    end
    foreach (gate_slots[k]) begin
      expect_framed(gate_slots[k], 1'(k % 2));
      load_and_check($sformatf("gate %0d %s", k, what), k % 2, gate_slots[k]);
    end
  endtask

  // Decoder export of one slot. A round that has already given its slot away
  // (write off) has its beats taken and dropped.
  task automatic export_all(int decoder, int slot, int tag, bit write);
    @(posedge clk);
    sched_ilv_ldpc_slot[decoder]   <= SLOT_W'(slot);
    sched_ilv_ldpc_export[decoder] <= write;
    for (int k = 0; k < LOAD_BEATS; k++) begin
      logic [DEC_CPC-1:0][CIRC_BITS-1:0][LLR_W-1:0] beat;
      for (int e = 0; e < DEC_CPC; e++) begin
        for (int o = 0; o < CIRC_BITS; o++) begin
          beat[e][o] = LLR_W'(export_of(tag, k * DEC_CPC + e, o));
          if (write) begin
            expect_llr[slot][k*DEC_CPC+e][o]   = export_of(tag, k * DEC_CPC + e, o);
            expect_known[slot][k*DEC_CPC+e][o] = 1'b1;
          end
        end
      end
      ldpc_ilv_export_valid[decoder] <= 1'b1;
      ldpc_ilv_export_circ[decoder]  <= 8'(k * DEC_CPC);
      ldpc_ilv_export_llr[decoder]   <= beat;
      @(posedge clk);
      while (!ilv_ldpc_export_ready[decoder]) @(posedge clk);
      if ($urandom_range(0, 3) == 0) begin
        ldpc_ilv_export_valid[decoder] <= 1'b0;
        @(posedge clk);
      end
    end
    ldpc_ilv_export_valid[decoder] <= 1'b0;
    @(posedge clk);
    sched_ilv_ldpc_export[decoder] <= 1'b1;
  endtask

  // Global bank model: checks the a-priori input and answers each beat with
  // new LLRs. At the cores' rate it returns each beat BANK_LATENCY cycles
  // after its input, and with random stalls it answers 40 beats behind. Up
  // to two passes are in flight. Pass n of the run uses context n mod 2,
  // which is also its entry in the per-pass arrays below.
  localparam int LAG = 40;
  localparam int RING = GLOBAL_PASSES;
  int in_take_cycle[RING][GLOBAL_BEATS];
  int credit = 0;
  int done_seq = 0;
  int pass_tag[RING];
  int pass_slot[RING];
  int pass_start[RING];
  int first_data_in[RING];
  int last_in[RING];
  int last_out[RING];
  int done_cycle[RING];
  int in_beats[RING];
  int out_beats[RING];
  int apriori_wrong[RING];
  int starved[RING];
  int held[RING];
  bit done_seen[RING];
  bit abort_sent[RING];
  bit aborted[RING];
  int abort_beat[RING];

  // Slot contents at the start of each pass, which its a-priori input carries
  int pass_llr[RING][CODE_CIRCS][CIRC_BITS];

  function automatic int apriori_of(int r, int n);
    int rel, d, c, o;
    rel = n - DATA_START;
    if ((rel >= 0 && rel < 1152) || (rel >= 1176 && rel < 1176 + 36288)) begin
      d = (rel < 1152) ? rel : rel - 24;
      place(d, c, o);
      return pass_llr[r][c][o];
    end
    if (rel >= -24 && rel < 0) return SYNC_MARK1[-1-rel] ? -LMAX : LMAX;
    if (rel >= 1152 && rel < 1176) return SYNC_MARK2[1175-rel] ? -LMAX : LMAX;
    return 0;
  endfunction

  // Bank input
  always @(posedge clk) begin
    bit want;
    int r;
    r = in_seq % RING;
    if (gdet_mode == BANK_CORES) begin
      credit = (credit < 2 * BEAT_COST) ? credit + CORE_CREDIT : credit;
      want   = (in_seq < passes_started) && (credit >= BEAT_COST);
    end else if (gdet_mode == BANK_FREE) begin
      want = (in_seq < passes_started);
    end else begin
      want = (in_seq < passes_started) && ($urandom_range(0, 2) != 0);
    end
    ilv_gdet_ready <= want;
    if (ilv_gdet_ready && !ilv_gdet_valid && (in_seq < passes_started)) begin
      starved[r]++;
    end
    if (ilv_gdet_valid && ilv_gdet_ready) begin
      if (in_seq >= passes_started) begin
        $error("global input beat with no pass started");
        errors++;
      end
      if (gdet_mode == BANK_CORES) begin
        credit -= BEAT_COST;
      end
      if (ilv_gdet_start != (in_beats[r] == 0)) begin
        $error("global start flag wrong at beat %0d of pass %0d", in_beats[r], pass_tag[r]);
        errors++;
      end
      // After an abort the pass sends zero samples with their flags set and
      // zero a-priori LLRs, from some beat on and to the end of the sector
      if (abort_sent[r] && !aborted[r] && (ilv_gdet_erasure == '1) && (ilv_gdet_sample == '0) &&
          (ilv_gdet_apriori == '0)) begin
        aborted[r] = 1'b1;
        abort_beat[r] = in_beats[r];
      end
      for (int i = 0; i < GLOBAL_LANES; i++) begin
        int n;
        logic [EQ_W-1:0] sample;
        logic flag;
        n = GLOBAL_LANES * in_beats[r] + i;
        if (aborted[r]) begin
          if ((ilv_gdet_sample[i] !== '0) || (ilv_gdet_erasure[i] !== 1'b1) ||
              (ilv_gdet_apriori[i] !== '0)) begin
            $error("aborted pass: stream bit %0d not blank", n);
            errors++;
          end
          continue;
        end
        sample = (n < 8 * WORDS) ? sample_of(n) : '0;
        flag   = (n < 8 * WORDS) ? erased(n) : 1'b1;
        if ((ilv_gdet_sample[i] !== sample) || (ilv_gdet_erasure[i] !== flag)) begin
          $error("global sample %0d wrong", n);
          errors++;
        end
        if (sext(ilv_gdet_apriori[i]) != apriori_of(r, n)) begin
          if (apriori_wrong[r] < 10) begin
            $error("a-priori of stream bit %0d is %0d, expected %0d", n, sext(ilv_gdet_apriori[i]),
                   apriori_of(r, n));
          end
          apriori_wrong[r]++;
        end
      end
      if ((first_data_in[r] < 0) && (GLOBAL_LANES * (in_beats[r] + 1) > DATA_START)) begin
        first_data_in[r] = cycle;
      end
      in_take_cycle[r][in_beats[r]] = cycle;
      in_beats[r]++;
      if (in_beats[r] == GLOBAL_BEATS) begin
        last_in[r] = cycle;
        in_seq++;
      end
    end
  end

  // Bank output. The output count is kept in the process that drives the
  // next beat, so the beat number does not depend on the order in which the
  // simulator runs the two processes at an edge.
  always @(posedge clk) begin
    bit send;
    int m;
    int r;
    if (gdet_ilv_valid && gdet_ilv_ready) begin
      r = out_seq % RING;
      out_beats[r]++;
      if (out_beats[r] == GLOBAL_BEATS) begin
        last_out[r] = cycle;
        out_seq++;
      end
    end
    r = out_seq % RING;
    if (gdet_ilv_valid && !gdet_ilv_ready) begin
      held[r]++;
    end
    m = out_beats[r];
    send = 1'b0;
    if (out_seq < passes_started) begin
      if (gdet_mode != BANK_RANDOM) begin
        send = (m < in_beats[r]) && (cycle >= in_take_cycle[r][m] +
            ((gdet_mode == BANK_CORES) ? BANK_LATENCY : FREE_LATENCY));
      end else begin
        send = ((in_beats[r] > m + LAG) || (in_beats[r] == GLOBAL_BEATS)) &&
            ($urandom_range(0, 3) != 0);
      end
    end
    if (!(gdet_ilv_valid && !gdet_ilv_ready)) begin
      logic [GLOBAL_LANES-1:0][LLR_W-1:0] beat;
      for (int i = 0; i < GLOBAL_LANES; i++) begin
        // The bank's lanes past the record are 0
        beat[i] = (GLOBAL_LANES * m + i < 8 * WORDS) ?
            LLR_W'(global_of(pass_tag[r], GLOBAL_LANES * m + i)) : '0;
      end
      gdet_ilv_valid <= send;
      gdet_ilv_llr   <= beat;
    end
  end

  // Passes end in the order in which they started, one at a time, on the
  // context of the oldest pass, and only once it has its whole output
  always @(posedge clk) begin
    if (rst_n && (ilv_sched_gdet_done != '0)) begin
      int r;
      r = done_seq % RING;
      if ((ilv_sched_gdet_done != GLOBAL_PASSES'(1 << r)) || (done_seq >= passes_started)) begin
        $error("pass done %b, expected pass %0d on context %0d", ilv_sched_gdet_done, done_seq, r);
        errors++;
      end else if (out_beats[r] != GLOBAL_BEATS) begin
        $error("pass %0d done after %0d output beats", pass_tag[r], out_beats[r]);
        errors++;
      end
      done_cycle[r] = cycle;
      done_seen[r]  = 1'b1;
      done_seq++;
    end
  end

  // Starts a pass as soon as the buffer is ready and returns its context.
  // The ready is read one edge later than the last start, which it has not
  // yet seen in the cycle of that start.
  task automatic start_pass(input int slot, input int pass, output int r);
    @(posedge clk);
    while (!ilv_sched_gdet_ready) @(posedge clk);
    r = passes_started % RING;
    for (int c = 0; c < CODE_CIRCS; c++) begin
      for (int o = 0; o < CIRC_BITS; o++) begin
        pass_llr[r][c][o] = expect_llr[slot][c][o];
      end
    end
    pass_tag[r]      = pass;
    pass_slot[r]     = slot;
    in_beats[r]      = 0;
    out_beats[r]     = 0;
    apriori_wrong[r] = 0;
    first_data_in[r] = -1;
    starved[r]       = 0;
    held[r]          = 0;
    done_seen[r]     = 1'b0;
    abort_sent[r]    = 1'b0;
    aborted[r]       = 1'b0;
    sched_ilv_gdet_slot  <= SLOT_W'(slot);
    sched_ilv_gdet_start <= 1'b1;
    pass_start[r] = cycle + 1;
    @(posedge clk);
    passes_started++;
    sched_ilv_gdet_start <= 1'b0;
  endtask

  task automatic abort_pass(int r);
    sched_ilv_gdet_abort[r] <= 1'b1;
    abort_sent[r] = 1'b1;
    @(posedge clk);
    sched_ilv_gdet_abort[r] <= 1'b0;
  endtask

  // Waits for the end of a pass and checks it. A pass that ran to its end
  // leaves the bank's LLRs in its slot.
  task automatic finish_pass(int r, int mode);
    int c, o;
    while (!done_seen[r]) @(posedge clk);
    $display("global pass %0d on slot %0d: %0d beats in, %0d out, %0d wrong a-priori LLRs",
             pass_tag[r], pass_slot[r], in_beats[r], out_beats[r], apriori_wrong[r]);
    if ((in_beats[r] != GLOBAL_BEATS) || (out_beats[r] != GLOBAL_BEATS)) begin
      $error("global pass took %0d beats in and %0d out, expected %0d", in_beats[r], out_beats[r],
             GLOBAL_BEATS);
      errors++;
    end
    if (mode != BANK_RANDOM) begin
      $display(
          "global pass %0d cycles: start to first data beat %0d, first data beat to last input %0d (%0d cycles without input), %0d cycles with an output beat held, last output to done %0d, start to done %0d",
          pass_tag[r], first_data_in[r] - pass_start[r], last_in[r] - first_data_in[r], starved[r],
          held[r], done_cycle[r] - last_out[r], done_cycle[r] - pass_start[r]);
    end
    errors += apriori_wrong[r];
    if (abort_sent[r]) begin
      $display("aborted pass %0d on slot %0d: blank from input beat %0d", pass_tag[r],
               pass_slot[r], aborted[r] ? abort_beat[r] : -1);
    end else begin
      for (int d = 0; d < MEDIA_BITS; d++) begin
        place(d, c, o);
        expect_llr[pass_slot[r]][c][o] = global_of(pass_tag[r], stream_of(d));
      end
    end
  endtask

  // One global pass over a slot, checked, with the slot's new contents
  task automatic global_pass(int slot, int pass, int mode);
    int r;
    gdet_mode = mode;
    credit = 0;
    start_pass(slot, pass, r);
    finish_pass(r, mode);
  endtask

  // A pass aborted after some input beats: it must still feed and drain the
  // bank to the end of the sector, and write nothing more into the slot,
  // which the scheduler gives to a decoder at once
  task automatic aborted_pass(int slot, int pass, int beats_before, int decoder, int tag);
    int r;
    gdet_mode = BANK_RANDOM;
    start_pass(slot, pass, r);
    while (in_beats[r] < beats_before) @(posedge clk);
    abort_pass(r);
    fork
      export_all(decoder, slot, tag, 1'b1);
      finish_pass(r, BANK_RANDOM);
    join
    if (!aborted[r]) begin
      $error("aborted pass %0d never went blank", pass);
      errors++;
    end
  endtask

  // Two passes back to back on two slots. The second starts once the buffer
  // has fed the first one's record to the bank, while the first still drains.
  // The second pass's first data beat must follow the first's last input
  // beat by no more than the reverse fill, and it must reach the bank before
  // the first pass ends.
  task automatic overlapped_passes(int first_slot, int second_slot, int pass, int mode);
    int first, second;
    int gap;
    gdet_mode = mode;
    credit = 0;
    start_pass(first_slot, pass, first);
    start_pass(second_slot, pass + 1, second);
    $display("second pass started %0d cycles after the first",
             pass_start[second] - pass_start[first]);
    fork
      finish_pass(first, mode);
      finish_pass(second, mode);
    join
    gap = first_data_in[second] - last_in[first];
    $display(
        "overlapped passes: second's first data beat %0d cycles after the first's last input beat, %0d cycles before the first's done; period (first data beat to first data beat) %0d, done to done %0d",
        gap, done_cycle[first] - first_data_in[second],
        first_data_in[second] - first_data_in[first], done_cycle[second] - done_cycle[first]);
    if (first_data_in[second] >= done_cycle[first]) begin
      $error("second pass fed the bank only after the first pass ended");
      errors++;
    end
    if ((mode != BANK_RANDOM) && (gap > OVERLAP_GAP_MAX)) begin
      $error("second pass's input followed the first's by %0d cycles, limit %0d", gap,
             OVERLAP_GAP_MAX);
      errors++;
    end
  endtask

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Reception
    sched_ilv_rx_start <= 1'b1;
    sched_ilv_rx_slot  <= SLOT_W'(2);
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

    // Placement and erasure injection, seen by both decoders
    expect_framed(2, 1'b0);
    load_and_check("framed", 0, 2);
    load_and_check("framed", 1, 2);

    // Export and read back
    export_all(0, 2, 1, 1'b1);
    repeat (3) @(posedge clk);
    load_and_check("export", 1, 2);

    // A global pass while decoder 1 exports into and loads another slot, and
    // a last-round export that must not write
    forget(3);
    fork
      global_pass(2, 1, BANK_RANDOM);
      begin
        repeat (300) @(posedge clk);
        export_all(1, 3, 2, 1'b1);
        export_all(0, 3, 5, 1'b0);
        load_and_check("export beside a pass", 1, 3);
      end
    join
    load_and_check("global", 0, 2);

    // Both decoders at once: exports into two slots, then loads of both
    fork
      export_all(0, 2, 3, 1'b1);
      export_all(1, 3, 4, 1'b1);
    join
    fork
      load_and_check("two exports", 0, 3);
      load_and_check("two exports", 1, 2);
    join

    // The global pass at the cores' rate, with a decoder loading beside it
    fork
      global_pass(2, 2, BANK_CORES);
      begin
        repeat (500) @(posedge clk);
        load_and_check("load beside a pass", 0, 3);
      end
    join
    load_and_check("paced global", 1, 2);

    // The buffer's own rate, with a bank that never stalls
    global_pass(2, 3, BANK_FREE);
    load_and_check("free global", 0, 2);

    // A pass aborted in group 3, whose slot goes to a decoder at once
    aborted_pass(2, 4, 700, 1, 6);
    load_and_check("after an aborted pass", 0, 2);

    // Two receptions at full rate. The second sector's framed beats follow
    // the first sector's last beat while its last group still drains, and
    // each sector's words must land in its own slot.
    begin
      int first_end;
      int second_start;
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
        wait_rx_done(2);
      join
      $display("back to back: second sector's first framed beat %0d cycles after the first's last",
               second_start - first_end);
      if (second_start - first_end > 8) begin
        $error("second sector waited %0d cycles for the first to end", second_start - first_end);
        errors++;
      end
      expect_framed(0, 1'b0);
      expect_framed(1, 1'b1);
      fork
        load_and_check("first of two", 0, 0);
        load_and_check("second of two", 1, 1);
      join
    end


    // Two passes in flight on the two slots just received, at the cores' rate and with random stalls
    overlapped_passes(0, 1, 5, BANK_CORES);
    fork
      load_and_check("first of two passes", 0, 0);
      load_and_check("second of two passes", 1, 1);
    join
    overlapped_passes(1, 0, 7, BANK_RANDOM);
    fork
      load_and_check("first of two random passes", 0, 1);
      load_and_check("second of two random passes", 1, 0);
    join

    // The first pass aborted while it drains and the second is fed. Its slot
    // goes to a decoder at once, and the second pass must run to its end.
    begin
      int first, second;
      gdet_mode = BANK_CORES;
      credit = 0;
      start_pass(0, 9, first);
      start_pass(1, 10, second);
      if (done_seen[first]) begin
        $error("first pass ended before the second started");
        errors++;
      end
      abort_pass(first);
      fork
        export_all(0, 0, 7, 1'b1);
        finish_pass(first, BANK_CORES);
        finish_pass(second, BANK_CORES);
      join
      fork
        load_and_check("first pass aborted while draining", 1, 0);
        load_and_check("second pass beside an aborted first", 0, 1);
      join
    end

    // The second pass aborted while it is fed and the first still drains
    begin
      int first, second;
      gdet_mode = BANK_CORES;
      credit = 0;
      start_pass(0, 11, first);
      start_pass(1, 12, second);
      while (in_beats[second] < 60) @(posedge clk);
      if (done_seen[first]) begin
        $error("first pass ended before the second was aborted");
        errors++;
      end
      abort_pass(second);
      fork
        export_all(1, 1, 8, 1'b1);
        finish_pass(first, BANK_CORES);
        finish_pass(second, BANK_CORES);
      join
      if (!aborted[second]) begin
        $error("aborted second pass never went blank");
        errors++;
      end
      fork
        load_and_check("first pass beside an aborted second", 0, 0);
        load_and_check("second pass aborted while fed", 1, 1);
      join
    end

    // Four read gates in a row. The first is held for exactly the record and
    // the next start comes before its record ends. The others are held 11,
    // 10 and 9 words past the record with low times of 1, 2 and 3 cycles, at
    // full rate, so each later start comes while those words still arrive.
    // Every record must start at its marked word.
    run_gates("in a row", '{2, 3, 0, 1}, '{0, 11, 10, 9}, '{1, 1, 2, 3});

    // A read gate that falls 3,000 words into its record, then a full one.
    // The second record must still start at its mark, and the first one's
    // reception must end. Its slot keeps the earlier record's samples from
    // word 3,000 on, which are the same test samples.
    run_gates("after a short gate", '{2, 3}, '{3000 - WORDS, 9}, '{5, 1});

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $error("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
