// Unit testbench for the sector sequencer
module kr_seq_tb;
  import kr_pkg::*;

  localparam int unsigned FIR_TAPS = 12;
  localparam int unsigned ENCODE_CYCLES = 24;
  localparam int unsigned WRITE_CYCLES = 60;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam int unsigned GATE_QUIET = 24;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Ports
  logic hif_seq_cmd_valid = 1'b0;
  logic hif_seq_cmd_ready;
  logic [127:0] hif_seq_cmd_data = '0;
  logic hif_seq_cmd_last = 1'b0;
  logic seq_hif_cpl_valid;
  logic seq_hif_cpl_ready = 1'b0;
  logic [127:0] seq_hif_cpl_data;
  logic seq_hif_cpl_last;
  logic hif_seq_reg_valid = 1'b0;
  logic seq_hif_reg_ready;
  reg_req_t hif_seq_reg_req = '0;
  logic seq_hif_rsp_valid;
  reg_rsp_t seq_hif_rsp;
  logic hif_seq_host_reset = 1'b0;
  logic seq_hif_error_event;
  logic read_gate = 1'b0;
  logic write_gate = 1'b0;
  logic sector_pulse = 1'b0;
  logic seq_wrf_hdr_valid;
  logic seq_wrf_hdr_ready = 1'b0;
  wrf_hdr_t seq_wrf_hdr;
  logic seq_wrf_data_valid;
  logic seq_wrf_data_ready = 1'b0;
  logic [127:0] seq_wrf_data;
  logic seq_wrf_data_last;
  logic seq_wrf_data_bad;
  logic wrf_seq_cw_ready = 1'b0;
  logic seq_wrf_start;
  logic [15:0][2:0] seq_wrf_precomp;
  logic seq_wrf_drop;
  logic wrf_seq_done = 1'b0;
  logic wrf_seq_done_short = 1'b0;
  logic wrf_seq_busy = 1'b0;
  logic sched_seq_admit = 1'b1;
  logic [SLOT_W-1:0] sched_seq_slot = '0;
  logic seq_rx_start;
  rx_cmd_t seq_rx_cmd;
  profile_t seq_rx_profile;
  logic rx_seq_busy = 1'b0;
  logic rx_seq_replay_busy = 1'b0;
  logic sched_seq_cpl_valid = 1'b0;
  logic seq_sched_cpl_ready;
  rd_cpl_t sched_seq_cpl = '0;
  logic seq_sched_data_req;
  logic [RBUF_W-1:0] seq_sched_data_rbuf;
  logic sched_seq_data_valid = 1'b0;
  logic seq_sched_data_ready;
  logic [127:0] sched_seq_data = '0;
  logic sched_seq_data_last = 1'b0;
  logic [EPOCH_W-1:0] seq_sched_epoch;
  logic seq_adapt_reg_valid;
  logic adapt_seq_reg_ready = 1'b0;
  reg_req_t seq_adapt_reg_req;
  logic adapt_seq_rsp_valid = 1'b0;
  reg_rsp_t adapt_seq_rsp = '0;

  kr_seq #(
      .FIR_TAPS(FIR_TAPS)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .hif_seq_cmd_valid(hif_seq_cmd_valid),
      .hif_seq_cmd_ready(hif_seq_cmd_ready),
      .hif_seq_cmd_data(hif_seq_cmd_data),
      .hif_seq_cmd_last(hif_seq_cmd_last),
      .seq_hif_cpl_valid(seq_hif_cpl_valid),
      .seq_hif_cpl_ready(seq_hif_cpl_ready),
      .seq_hif_cpl_data(seq_hif_cpl_data),
      .seq_hif_cpl_last(seq_hif_cpl_last),
      .hif_seq_reg_valid(hif_seq_reg_valid),
      .seq_hif_reg_ready(seq_hif_reg_ready),
      .hif_seq_reg_req(hif_seq_reg_req),
      .seq_hif_rsp_valid(seq_hif_rsp_valid),
      .seq_hif_rsp(seq_hif_rsp),
      .hif_seq_host_reset(hif_seq_host_reset),
      .seq_hif_error_event(seq_hif_error_event),
      .read_gate(read_gate),
      .write_gate(write_gate),
      .sector_pulse(sector_pulse),
      .seq_wrf_hdr_valid(seq_wrf_hdr_valid),
      .seq_wrf_hdr_ready(seq_wrf_hdr_ready),
      .seq_wrf_hdr(seq_wrf_hdr),
      .seq_wrf_data_valid(seq_wrf_data_valid),
      .seq_wrf_data_ready(seq_wrf_data_ready),
      .seq_wrf_data(seq_wrf_data),
      .seq_wrf_data_last(seq_wrf_data_last),
      .seq_wrf_data_bad(seq_wrf_data_bad),
      .wrf_seq_cw_ready(wrf_seq_cw_ready),
      .seq_wrf_start(seq_wrf_start),
      .seq_wrf_precomp(seq_wrf_precomp),
      .seq_wrf_drop(seq_wrf_drop),
      .wrf_seq_done(wrf_seq_done),
      .wrf_seq_done_short(wrf_seq_done_short),
      .wrf_seq_busy(wrf_seq_busy),
      .sched_seq_admit(sched_seq_admit),
      .sched_seq_slot(sched_seq_slot),
      .seq_rx_start(seq_rx_start),
      .seq_rx_cmd(seq_rx_cmd),
      .seq_rx_profile(seq_rx_profile),
      .rx_seq_busy(rx_seq_busy),
      .rx_seq_replay_busy(rx_seq_replay_busy),
      .sched_seq_cpl_valid(sched_seq_cpl_valid),
      .seq_sched_cpl_ready(seq_sched_cpl_ready),
      .sched_seq_cpl(sched_seq_cpl),
      .seq_sched_data_req(seq_sched_data_req),
      .seq_sched_data_rbuf(seq_sched_data_rbuf),
      .sched_seq_data_valid(sched_seq_data_valid),
      .seq_sched_data_ready(seq_sched_data_ready),
      .sched_seq_data(sched_seq_data),
      .sched_seq_data_last(sched_seq_data_last),
      .seq_sched_epoch(seq_sched_epoch),
      .seq_adapt_reg_valid(seq_adapt_reg_valid),
      .adapt_seq_reg_ready(adapt_seq_reg_ready),
      .seq_adapt_reg_req(seq_adapt_reg_req),
      .adapt_seq_rsp_valid(adapt_seq_rsp_valid),
      .adapt_seq_rsp(adapt_seq_rsp)
  );

  // Bookkeeping
  int expected_events = 0;
  int seen_events = 0;
  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Activity totals for the summary
  int total_read_starts = 0;
  int total_replay_starts = 0;
  int total_write_starts = 0;
  int total_drops = 0;
  int total_underruns = 0;
  int total_short = 0;
  int total_bad = 0;
  int total_flushed = 0;
  int total_host_resets = 0;
  int total_gates = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (seq_rx_start && seq_rx_cmd.replay) total_replay_starts++;
      if (seq_rx_start && !seq_rx_cmd.replay) total_read_starts++;
      if (seq_wrf_start) total_write_starts++;
      if (seq_wrf_drop) total_drops++;
      if (wrf_seq_done && wrf_seq_done_short) total_short++;
      if (seq_hif_cpl_valid && seq_hif_cpl_ready && partial_cpl.size() == 0) begin
        if (seq_hif_cpl_data[23:20] == ST_WRITE_UNDERRUN) total_underruns++;
        if (seq_hif_cpl_data[23:20] == ST_BAD_COMMAND) total_bad++;
        if (seq_hif_cpl_data[23:20] == ST_FLUSHED) total_flushed++;
      end
    end
  end

  // The error event pulses once for every cycle in which a new ERR_STATUS bit is set
  always @(posedge clk) if (rst_n && seq_hif_error_event) seen_events++;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("[%0d] %s", cycle, what);
    end
  endtask

  // Seed, written from the sector format specification
  function automatic logic [31:0] model_seed(input logic [47:0] lba, input logic [63:0] key);
    logic [31:0] a;
    logic [31:0] b;
    a = lba[31:0] ^ key[31:0];
    a = a + (key[63:32] ^ {16'h0, lba[47:32]});
    b = a ^ (a << 13);
    b = b ^ (b >> 17);
    b = b ^ (b << 5);
    b = b + 32'h9E37_79B9;
    return (b == 32'h0) ? 32'h5A5A_C3C3 : b;
  endfunction

  function automatic logic [127:0] write_beat(input logic [47:0] lba, input int index);
    return {lba[31:0] ^ 32'(index * 7919), 32'(index), ~lba[31:0], lba[31:0] + 32'(index)};
  endfunction

  function automatic logic [127:0] read_beat(input logic [47:0] lba, input int index);
    return {32'(index), lba[31:0] ^ 32'hA5A5_0000, 32'(index * 31), ~lba[31:0]};
  endfunction

  // Register model: words of the channel registers as the interface table gives
  localparam int unsigned PROFILE_WORDS = 27;
  logic [31:0] profile_model[ZONES][PROFILE_WORDS];
  logic [31:0] profile_field_mask[PROFILE_WORDS];
  logic [63:0] key_model;
  logic [7:0] err_model;
  int unsigned count_ignored_model;
  int unsigned count_flushed_model;
  int unsigned count_epoch_drop_model;
  int unsigned count_sectors_model;
  int epoch_model;
  bit halted_model;

  function automatic logic [31:0] profile_reset_word(input int word);
    if (word < 16) return 32'(FIR_NOMINAL_TAPS[FIR_TAPS-FIR_TAPS_MIN][word]);
    case (word)
      16: return 32'hE000_2010;
      17: return 32'h0000_00F0;
      18: return 32'h0040_6100;
      19: return 32'h8;
      20: return 32'h0080_6495;
      21: return 32'h0400_00E8;
      22: return 32'h0008_0864;
      23: return 32'h0;
      24: return 32'h0;
      25: return 32'h20;
      26: return 32'h0000_0443;
      default: return 32'h0;
    endcase
  endfunction

  task automatic model_reset();
    for (int word = 0; word < PROFILE_WORDS; word++) begin
      if (word < 16) profile_field_mask[word] = 32'h3FF;
      else
        case (word)
          16: profile_field_mask[word] = 32'hFFFF_FFFF;
          17: profile_field_mask[word] = 32'hFF;
          18: profile_field_mask[word] = 32'h007F_FFFF;
          19: profile_field_mask[word] = 32'hF;
          20: profile_field_mask[word] = 32'h0FFF_FFFF;
          21: profile_field_mask[word] = 32'h0FFF_00FF;
          22: profile_field_mask[word] = 32'h00FF_FF7F;
          23: profile_field_mask[word] = 32'h00FF_FFFF;
          24: profile_field_mask[word] = 32'h00FF_FFFF;
          25: profile_field_mask[word] = 32'hFF;
          26: profile_field_mask[word] = 32'h0000_0773;
          default: profile_field_mask[word] = 32'h0;
        endcase
      for (int zone = 0; zone < ZONES; zone++) profile_model[zone][word] = profile_reset_word(word);
    end
    key_model = '0;
    err_model = '0;
    count_ignored_model = 0;
    count_flushed_model = 0;
    count_epoch_drop_model = 0;
    count_sectors_model = 0;
    epoch_model = 0;
    halted_model = 0;
  endtask

  // Expected profile copy, built from the word view
  function automatic profile_t expected_profile(input int zone);
    profile_t profile;
    logic [31:0] word;
    profile = '0;
    for (int tap = 0; tap < 16; tap++) profile.fir_tap[tap] = profile_model[zone][tap][9:0];
    word = profile_model[zone][16];
    profile.target[0] = word[7:0];
    profile.target[1] = word[15:8];
    profile.target[2] = word[23:16];
    profile.target[3] = word[31:24];
    profile.target[4] = profile_model[zone][17][7:0];
    word = profile_model[zone][18];
    profile.agc_gain_init = word[11:0];
    profile.agc_shift = word[15:12];
    profile.agc_amplitude = word[22:16];
    profile.baseline_shift = profile_model[zone][19][3:0];
    word = profile_model[zone][20];
    profile.acq_kp_shift = word[3:0];
    profile.acq_ki_shift = word[7:4];
    profile.acq_detect = word[15:8];
    profile.acq_bits = word[27:16];
    word = profile_model[zone][21];
    profile.trk_kp_shift = word[3:0];
    profile.trk_ki_shift = word[7:4];
    profile.fallback_bits = word[27:16];
    word = profile_model[zone][22];
    profile.ta_threshold = word[6:0];
    profile.ta_guard_before = word[15:8];
    profile.ta_guard_after = word[23:16];
    for (int entry = 0; entry < 8; entry++) begin
      profile.precomp[entry]   = profile_model[zone][23][3*entry+:3];
      profile.precomp[entry+8] = profile_model[zone][24][3*entry+:3];
    end
    profile.llr_scale = profile_model[zone][25][7:0];
    word = profile_model[zone][26];
    profile.global_iters = word[1:0];
    profile.local_iters = word[6:4];
    profile.deadline_pulses = word[10:8];
    return profile;
  endfunction

  // Register access
  logic [31:0] last_rdata;
  bit last_slverr;

  task automatic reg_access(input logic [11:0] addr, input bit write, input logic [31:0] wdata,
                            input logic [3:0] strb);
    int wait_cycles;
    @(negedge clk);
    hif_seq_reg_req   = '{addr: addr, write: write, wdata: wdata, strb: strb};
    hif_seq_reg_valid = 1'b1;
    do @(posedge clk); while (!seq_hif_reg_ready);
    @(negedge clk);
    hif_seq_reg_valid = 1'b0;
    wait_cycles = 0;
    while (!seq_hif_rsp_valid) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 200) begin
        check(0, $sformatf("no register response at 0x%03h", addr));
        return;
      end
    end
    last_rdata  = seq_hif_rsp.rdata;
    last_slverr = seq_hif_rsp.slverr;
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] mask;
    int zone;
    int word;
    reg_access(addr, 1'b1, wdata, strb);
    mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    if (addr >= 12'h400 && addr < 12'h800 && addr[6:0] < 7'h6C && addr[1:0] == 0) begin
      zone = (addr - 12'h400) / 128;
      word = addr[6:2];
      profile_model[zone][word] = ((profile_model[zone][word] & ~mask) | (wdata & mask)) &
          profile_field_mask[word];
    end else if (addr == REG_DRIVE_KEY_LO) begin
      key_model[31:0] = (key_model[31:0] & ~mask) | (wdata & mask);
    end else if (addr == REG_DRIVE_KEY_HI) begin
      key_model[63:32] = (key_model[63:32] & ~mask) | (wdata & mask);
    end else if (addr == REG_ERR_STATUS) begin
      err_model = err_model & ~(wdata[7:0] & mask[7:0]);
    end else if (addr == REG_CH_CTRL && strb[0] && wdata[0]) begin
      halted_model = 0;
    end
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] expected,
                            input bit slverr = 0);
    reg_access(addr, 1'b0, 32'h0, 4'hF);
    check(last_slverr == slverr, $sformatf("slverr at 0x%03h: got %0d", addr, last_slverr));
    if (!slverr)
      check(last_rdata == expected, $sformatf(
            "read 0x%03h: got 0x%08h expected 0x%08h", addr, last_rdata, expected));
  endtask

  // Adaptation port placeholder: answers after a delay with slverr
  initial begin
    forever begin
      @(negedge clk);
      if (seq_adapt_reg_valid) begin
        reg_req_t request;
        repeat ($urandom_range(0, 3)) @(negedge clk);
        adapt_seq_reg_ready = 1'b1;
        request = seq_adapt_reg_req;
        @(negedge clk);
        adapt_seq_reg_ready = 1'b0;
        repeat ($urandom_range(0, 3)) @(negedge clk);
        adapt_seq_rsp_valid = 1'b1;
        adapt_seq_rsp = '{rdata: {20'hADA97, request.addr}, slverr: 1'b1};
        @(negedge clk);
        adapt_seq_rsp_valid = 1'b0;
      end
    end
  end

  // Command model
  typedef struct {
    logic [3:0]  opcode;
    logic [15:0] cmd_id;
    logic [47:0] lba;
    int          zone;
    bit          capture;
    bit          bad;
    bit          packet_done;
    bit          write_good;
    bit          started;
    bit          closed;
    bit          done;
    logic [3:0]  status;
    int          epoch;
    logic [31:0] seed;
    longint      order;
  } model_entry_t;

  typedef struct {
    logic [3:0]  status;
    logic [1:0]  global_iters;
    logic [3:0]  local_iters;
    logic [1:0]  mark;
    logic [15:0] erasures;
  } read_plan_t;

  model_entry_t model_queue[$];
  logic [31:0] write_seed[logic [31:0]];
  read_plan_t read_plan[logic [47:0]];
  logic [127:0] expected_cpl[$][$];
  // Codewords are dropped oldest first, so expected drops are kept in queue order
  logic [31:0] expected_drops[$];
  logic [31:0] expected_drop_order[longint];
  longint allocation_order = 0;
  logic [31:0] expected_writes[$];
  int retired_total = 0;

  typedef enum {
    M_DESC,
    M_DATA,
    M_DISCARD
  } model_parse_e;
  model_parse_e model_parse = M_DESC;
  int model_beats = 0;
  int model_current = -1;
  longint model_sequence_base = 0;

  // Index in model_queue of the oldest command that has neither started nor closed
  function automatic int model_head();
    for (int index = 0; index < model_queue.size(); index++)
    if (!model_queue[index].started && !model_queue[index].closed) return index;
    return -1;
  endfunction

  task automatic model_halt();
    if (!halted_model) err_model[ERR_HALTED] = 1'b1;
    halted_model = 1;
  endtask

  task automatic model_close_unwritten(input int index, input logic [3:0] status);
    model_queue[index].closed = 1;
    model_queue[index].status = status;
    if (model_queue[index].write_good)
      expected_drop_order[model_queue[index].order] = model_queue[index].lba[31:0];
  endtask

  // Descriptor and packet rules from the interface specification
  logic [7:0] err_before_packet;
  always @(posedge clk) begin
    err_before_packet = err_model;
    if (rst_n && hif_seq_cmd_valid && hif_seq_cmd_ready) begin
      if (model_parse == M_DESC) begin
        model_entry_t entry;
        cmd_desc_t desc;
        bit opcode_ok;
        desc = cmd_desc_t'(hif_seq_cmd_data);
        opcode_ok = desc.opcode inside {4'd1, 4'd2, 4'd3};
        entry = '{default: 0};
        entry.opcode = opcode_ok ? desc.opcode : 4'h0;
        entry.cmd_id = desc.cmd_id;
        entry.lba = desc.lba;
        entry.zone = desc.zone;
        entry.capture = desc.capture;
        entry.epoch = epoch_model;
        entry.order = allocation_order++;
        entry.seed = model_seed(desc.lba, key_model);
        entry.bad = !opcode_ok || (hif_seq_cmd_data[7:5] != 0) || (hif_seq_cmd_data[15:11] != 0) ||
            (hif_seq_cmd_data[127:80] != 0) || (desc.capture && desc.opcode != OP_READ) ||
            ((desc.opcode == OP_WRITE) == hif_seq_cmd_last);
        entry.packet_done = hif_seq_cmd_last;
        if (entry.bad) begin
          entry.closed = 1;
          entry.status = ST_BAD_COMMAND;
          err_model[ERR_BAD_COMMAND] = 1'b1;
        end else if (halted_model) begin
          entry.closed = 1;
          entry.status = ST_FLUSHED;
        end
        model_queue.push_back(entry);
        model_current = model_queue.size() - 1;
        if (desc.opcode == OP_WRITE) write_seed[desc.lba[31:0]] = entry.seed;
        if (entry.bad) model_halt();
        if (!hif_seq_cmd_last) begin
          model_parse = (!entry.bad && desc.opcode == OP_WRITE) ? M_DATA : M_DISCARD;
          model_beats = 0;
        end
      end else if (model_parse == M_DATA) begin
        model_beats++;
        if (hif_seq_cmd_last || model_beats == USER_BEATS) begin
          if (hif_seq_cmd_last && model_beats == USER_BEATS) begin
            model_queue[model_current].write_good = 1;
            if (model_queue[model_current].closed)
              expected_drop_order[model_queue[model_current].order] =
                  model_queue[model_current].lba[31:0];
          end else begin
            model_queue[model_current].bad = 1;
            model_queue[model_current].status = ST_BAD_COMMAND;
            model_queue[model_current].closed = 1;
            err_model[ERR_BAD_COMMAND] = 1'b1;
            model_halt();
          end
          if (hif_seq_cmd_last) begin
            model_queue[model_current].packet_done = 1;
            model_parse = M_DESC;
          end else begin
            model_parse = M_DISCARD;
          end
        end
      end else begin
        if (hif_seq_cmd_last) begin
          model_queue[model_current].packet_done = 1;
          model_parse = M_DESC;
        end
      end
    end
    if ((err_model & ~err_before_packet) != 0) expected_events++;
  end

  // Retire finished commands in order and build the expected completion stream
  task automatic model_retire();
    while (model_queue.size() > 0) begin
      model_entry_t entry;
      logic [127:0] packet[$];
      cpl_status_t beat;
      entry = model_queue[0];
      if (!entry.packet_done || !(entry.closed || (entry.started && entry.done))) break;
      void'(model_queue.pop_front());
      // the packet in progress keeps pointing at its own entry
      model_current--;
      retired_total++;
      if (entry.epoch != epoch_model) begin
        if (entry.started) count_epoch_drop_model++;
        continue;
      end
      beat = '0;
      beat.cmd_id = entry.cmd_id;
      beat.opcode = opcode_e'(entry.opcode);
      beat.status = status_e'(entry.status);
      beat.lba = entry.lba;
      if (entry.started && entry.opcode != OP_WRITE) begin
        beat.global_iters = read_plan[entry.lba].global_iters;
        beat.local_iters = read_plan[entry.lba].local_iters;
        beat.mark = mark_e'(read_plan[entry.lba].mark);
        beat.erasures = read_plan[entry.lba].erasures;
      end
      packet.push_back(beat);
      if (entry.started && entry.opcode != OP_WRITE && entry.status == ST_OK)
        for (int index = 0; index < USER_BEATS; index++)
        packet.push_back(read_beat(entry.lba, index));
      if (entry.status == ST_FLUSHED) count_flushed_model++;
      expected_cpl.push_back(packet);
    end
  endtask

  // Command stream driver
  logic [127:0] send_beats[$][$];
  int cmd_gap_max = 2;
  bit cmd_abort = 0;
  bit cmd_hold = 0;
  bit cmd_busy = 0;

  initial begin
    forever begin
      @(negedge clk);
      if (send_beats.size() > 0 && rst_n) begin
        logic [127:0] packet[$];
        cmd_busy = 1;
        packet   = send_beats.pop_front();
        for (int index = 0; index < packet.size() && !cmd_abort; index++) begin
          repeat ($urandom_range(0, cmd_gap_max)) @(negedge clk);
          while (cmd_hold) @(negedge clk);
          if (cmd_abort) break;
          hif_seq_cmd_valid = 1'b1;
          hif_seq_cmd_data  = packet[index][127:0];
          hif_seq_cmd_last  = (index == packet.size() - 1);
          do @(posedge clk); while (!(hif_seq_cmd_ready && hif_seq_cmd_valid) && !cmd_abort);
          @(negedge clk);
          hif_seq_cmd_valid = 1'b0;
        end
        cmd_busy = 0;
      end
    end
  end

  function automatic logic [127:0] descriptor(input logic [3:0] opcode, input logic [15:0] id,
                                              input logic [47:0] lba, input int zone,
                                              input bit capture = 0);
    cmd_desc_t desc;
    desc = '0;
    desc.opcode = opcode_e'(opcode);
    desc.capture = capture;
    desc.zone = ZONE_W'(zone);
    desc.cmd_id = id;
    desc.lba = lba;
    return desc;
  endfunction

  // The driver sets last on the final beat of each packet
  task automatic send_command(input logic [127:0] desc, input int data_beats,
                              input logic [47:0] lba);
    logic [127:0] packet[$];
    packet.push_back(desc);
    for (int index = 0; index < data_beats; index++) packet.push_back(write_beat(lba, index));
    send_beats.push_back(packet);
  endtask

  task automatic send_read(input logic [15:0] id, input logic [47:0] lba, input int zone = 0,
                           input bit capture = 0, input logic [3:0] status = ST_OK);
    read_plan[lba] = '{
        status: status,
        global_iters: 2'($urandom_range(1, 3)),
        local_iters: 4'($urandom_range(1, 12)),
        mark: 2'($urandom_range(1, 2)),
        erasures: 16'($urandom)
    };
    send_command(descriptor(OP_READ, id, lba, zone, capture), 0, lba);
  endtask

  task automatic send_redecode(input logic [15:0] id, input logic [47:0] lba, input int zone = 0,
                               input logic [3:0] status = ST_OK);
    read_plan[lba] = '{
        status: status,
        global_iters: 2'($urandom_range(1, 3)),
        local_iters: 4'($urandom_range(1, 12)),
        mark: 2'($urandom_range(1, 2)),
        erasures: 16'($urandom)
    };
    send_command(descriptor(OP_REDECODE, id, lba, zone), 0, lba);
  endtask

  task automatic send_write(input logic [15:0] id, input logic [47:0] lba, input int zone = 0,
                            input int data_beats = USER_BEATS);
    send_command(descriptor(OP_WRITE, id, lba, zone), data_beats, lba);
  endtask

  task automatic wait_sent(input bit must_finish = 1, input int limit = 20000);
    int guard = 0;
    while (send_beats.size() > 0 || cmd_busy) begin
      @(negedge clk);
      guard++;
      if (guard > limit) begin
        check(!must_finish, "command stream stuck");
        return;
      end
    end
    repeat (4) @(negedge clk);
  endtask

  // Completion monitor
  logic [127:0] received_cpl[$][$];
  logic [127:0] partial_cpl[$];
  int cpl_ready_percent = 90;

  always @(negedge clk) seq_hif_cpl_ready <= ($urandom_range(1, 100) <= cpl_ready_percent);

  always @(posedge clk) begin
    if (rst_n && seq_hif_cpl_valid && seq_hif_cpl_ready) begin
      partial_cpl.push_back(seq_hif_cpl_data);
      if (seq_hif_cpl_last) begin
        received_cpl.push_back(partial_cpl);
        partial_cpl = {};
      end
    end
  end

  // Trace for debugging with +verbose
  bit verbose = 0;
  initial verbose = $test$plusargs("verbose");
  always @(posedge clk) begin
    if (verbose && rst_n) begin
      if (seq_rx_start)
        $display(
            "[%0d] rx start tag %0d lba %0h replay %0d",
            cycle,
            seq_rx_cmd.tag,
            seq_rx_cmd.lba,
            seq_rx_cmd.replay
        );
      if (seq_wrf_start) $display("[%0d] write start", cycle);
      if (seq_sched_data_req) $display("[%0d] data request rbuf %0d", cycle, seq_sched_data_rbuf);
      if (seq_hif_cpl_valid && seq_hif_cpl_ready && seq_hif_cpl_last)
        $display("[%0d] completion last, %0d beats", cycle, partial_cpl.size() + 1);
      if (seq_wrf_drop) $display("[%0d] drop", cycle);
      if (seq_hif_cpl_valid && seq_hif_cpl_ready && partial_cpl.size() == 0)
        $display(
            "[%0d] completion id %04h status %0d",
            cycle,
            seq_hif_cpl_data[15:0],
            seq_hif_cpl_data[23:20]
        );
      if (sched_seq_cpl_valid && seq_sched_cpl_ready)
        $display(
            "[%0d] sched completion tag %0d status %0d",
            cycle,
            sched_seq_cpl.tag,
            sched_seq_cpl.status
        );
    end
  end

  // Write formatter partner
  typedef struct {
    logic [31:0] tag;
    int          state;     // 0 receiving, 1 encoding, 2 ready, 3 writing
    longint      ready_at;
  } codeword_t;
  codeword_t codewords[$];
  logic [31:0] started_writes[$];
  logic [31:0] dropped_writes[$];
  int pending_drops = 0;
  int receive_beat = 0;
  bit receiving_sector = 0;
  logic [31:0] receive_tag;
  int wrf_ready_percent = 80;
  logic [15:0][2:0] precomp_expected;
  bit write_active = 0;
  int write_count = 0;
  bit write_gate_seen;
  int write_ending = -1;

  function automatic int live_codewords();
    return codewords.size();
  endfunction

  always @(negedge clk) begin
    seq_wrf_hdr_ready <= !receiving_sector && live_codewords() < 2 && ($urandom_range(
        1, 100
    ) <= wrf_ready_percent);
    seq_wrf_data_ready <= receiving_sector && ($urandom_range(1, 100) <= wrf_ready_percent);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      codewords = {};
      pending_drops = 0;
      receiving_sector = 0;
      wrf_seq_cw_ready <= 1'b0;
    end else begin
      // header and data
      if (seq_wrf_hdr_valid && seq_wrf_hdr_ready) begin
        codeword_t word;
        word.tag = seq_wrf_hdr.lba_tag;
        word.state = 0;
        word.ready_at = 0;
        codewords.push_back(word);
        receiving_sector = 1;
        receive_beat = 0;
        receive_tag = seq_wrf_hdr.lba_tag;
        check(write_seed.exists(seq_wrf_hdr.lba_tag
              ) && seq_wrf_hdr.seed == write_seed[seq_wrf_hdr.lba_tag], $sformatf(
              "header seed for tag %08h", seq_wrf_hdr.lba_tag));
      end
      if (seq_wrf_data_valid && seq_wrf_data_ready) begin
        check(receiving_sector, "data beat without a header");
        if (!seq_wrf_data_bad)
          check(seq_wrf_data == write_beat({16'h0, receive_tag}, receive_beat), $sformatf(
                "write data beat %0d of tag %08h", receive_beat, receive_tag));
        receive_beat++;
        check(seq_wrf_data_last == (receive_beat == USER_BEATS) || seq_wrf_data_bad,
              "write data last flag");
        if (seq_wrf_data_last) begin
          receiving_sector = 0;
          if (seq_wrf_data_bad) begin
            void'(codewords.pop_back());
          end else begin
            codewords[codewords.size()-1].state = 1;
            codewords[codewords.size()-1].ready_at = cycle + ENCODE_CYCLES;
          end
        end
      end
      foreach (codewords[index])
      if (codewords[index].state == 1 && cycle >= codewords[index].ready_at)
        codewords[index].state = 2;

      // drops take the oldest codeword that is not being written
      if (seq_wrf_drop) pending_drops++;
      for (int index = 0; index < codewords.size(); index++) begin
        if (codewords[index].state != 3) begin
          if (pending_drops > 0 && codewords[index].state == 2) begin
            dropped_writes.push_back(codewords[index].tag);
            codewords.delete(index);
            pending_drops--;
          end
          break;
        end
      end

      // start and done
      if (seq_wrf_start) begin
        int found;
        found = -1;
        for (int index = 0; index < codewords.size(); index++)
        if (codewords[index].state != 3) begin
          found = index;
          break;
        end
        check(found >= 0 && codewords[found].state == 2, "write start without a ready codeword");
        if (found >= 0) begin
          codewords[found].state = 3;
          started_writes.push_back(codewords[found].tag);
        end
        write_active = 1;
        write_count = 0;
        write_ending = -1;
        precomp_expected = seq_wrf_precomp;
      end else if (write_active) begin
        check(seq_wrf_precomp == precomp_expected, "precompensation changed during a write");
        write_count++;
      end
      wrf_seq_done <= 1'b0;
      wrf_seq_done_short <= 1'b0;
      if (write_active && write_ending < 0) begin
        if (!write_gate) write_ending = 6;
        else if (write_count >= WRITE_CYCLES) write_ending = 0;
      end
      if (write_active && write_ending >= 0) begin
        if (write_ending == 0 || write_ending == 1) begin
          wrf_seq_done <= 1'b1;
          wrf_seq_done_short <= (write_ending == 1);
          write_active = 0;
          foreach (codewords[index])
          if (codewords[index].state == 3) begin
            codewords.delete(index);
            break;
          end
        end else begin
          write_ending--;
        end
      end
      wrf_seq_busy <= write_active;

      // the oldest codeword that is neither started nor dropped
      begin
        bit ready;
        ready = 0;
        for (int index = 0; index < codewords.size(); index++)
        if (codewords[index].state != 3) begin
          ready = (codewords[index].state == 2) && (pending_drops == 0);
          break;
        end
        wrf_seq_cw_ready <= ready;
      end
    end
  end

  // Receive path and scheduler partner
  typedef struct {
    logic [CMD_TAG_W-1:0] tag;
    logic [47:0]          lba;
    longint               due;
  } read_job_t;
  read_job_t read_jobs[$];
  logic [47:0] rbuf_lba[RESULT_BUFFERS];
  bit rbuf_used[RESULT_BUFFERS];
  logic [47:0] data_lba[$];
  int rx_hold = 0;
  int replay_hold = 0;
  int decode_max = 300;
  int decode_min = 20;
  bit sched_hold = 0;
  logic [SLOT_W-1:0] slot_before;

  always @(negedge clk) sched_seq_slot <= SLOT_W'($urandom);

  // A start that the model expects counts as receiver activity from the
  // cycle in which it is judged, until the partner's flags show it
  bit start_pending = 0;
  bit replay_pending = 0;
  always @(posedge clk) begin
    if (rx_seq_busy) start_pending <= 0;
    if (rx_seq_replay_busy) replay_pending <= 0;
  end

  // A replay also counts as running for two cycles after its flag falls, so
  // that a READ's first word follows the last replayed word with an empty cycle
  bit [1:0] replay_tail = 0;
  always @(posedge clk) replay_tail <= {replay_tail[0], rx_seq_replay_busy};

  function automatic bit replay_running();
    return rx_seq_replay_busy || replay_pending || replay_tail != 0;
  endfunction

  function automatic bit receiver_running();
    return rx_seq_busy || start_pending;
  endfunction

  always @(posedge clk) begin
    slot_before <= sched_seq_slot;
    if (rst_n && seq_rx_start) begin
      read_job_t job;
      job.tag = seq_rx_cmd.tag;
      job.lba = seq_rx_cmd.lba;
      job.due = cycle + $urandom_range(decode_min, decode_max);
      read_jobs.push_back(job);
      if (seq_rx_cmd.replay) replay_hold = 200;
      else rx_hold = 40;
    end
    if (rx_hold > 0) rx_hold--;
    if (replay_hold > 0) replay_hold--;
    rx_seq_busy <= (rx_hold > 0) || (replay_hold > 0);
    rx_seq_replay_busy <= (replay_hold > 0);
  end

  // completions in any order once due
  initial begin
    forever begin
      @(negedge clk);
      sched_seq_cpl_valid = 1'b0;
      for (int index = 0; index < read_jobs.size() && !sched_hold; index++) begin
        if (cycle >= read_jobs[index].due) begin
          read_job_t job;
          read_plan_t plan;
          rd_cpl_t report;
          int buffer;
          job = read_jobs[index];
          plan = read_plan[job.lba];
          buffer = -1;
          if (plan.status == ST_OK) begin
            for (int candidate = 0; candidate < RESULT_BUFFERS; candidate++)
            if (!rbuf_used[candidate]) begin
              buffer = candidate;
              break;
            end
            if (buffer < 0) continue;
            rbuf_used[buffer] = 1;
            rbuf_lba[buffer]  = job.lba;
          end
          report = '0;
          report.tag = job.tag;
          report.status = status_e'(plan.status);
          report.global_iters = plan.global_iters;
          report.local_iters = plan.local_iters;
          report.mark = mark_e'(plan.mark);
          report.erasures = plan.erasures;
          report.rbuf = (buffer < 0) ? '0 : RBUF_W'(buffer);
          sched_seq_cpl = report;
          sched_seq_cpl_valid = 1'b1;
          do @(posedge clk); while (!seq_sched_cpl_ready);
          read_jobs.delete(index);
          break;
        end
      end
    end
  end

  // result data on request
  always @(posedge clk) begin
    if (rst_n && seq_sched_data_req) begin
      check(rbuf_used[seq_sched_data_rbuf], "data request for a free result buffer");
      data_lba.push_back(rbuf_lba[seq_sched_data_rbuf]);
      rbuf_used[seq_sched_data_rbuf] = 0;
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      if (data_lba.size() > 0) begin
        logic [47:0] lba;
        lba = data_lba.pop_front();
        for (int index = 0; index < USER_BEATS; index++) begin
          sched_seq_data_valid = 1'b0;
          while ($urandom_range(0, 4) == 0) @(negedge clk);
          sched_seq_data_valid = 1'b1;
          sched_seq_data = read_beat(lba, index);
          sched_seq_data_last = (index == USER_BEATS - 1);
          do @(posedge clk); while (!seq_sched_data_ready);
          @(negedge clk);
        end
        sched_seq_data_valid = 1'b0;
        sched_seq_data_last  = 1'b0;
      end
    end
  end

  // Gates. The gate rises after a negedge, the sampling edge E follows, and
  // the start is expected from the flop that is set at E+1.
  longint last_drop_cycle = -100;
  always @(posedge clk) if (rst_n && seq_wrf_drop) last_drop_cycle <= cycle;

  // Decide the expected outcome in the cycle after E, as the interface table says
  task automatic model_gate(input bit read_rise, input bit write_rise, output bit expect_read,
                            output bit expect_write, output int head);
    logic [7:0] err_prior;
    err_prior = err_model;
    model_gate_rules(read_rise, write_rise, expect_read, expect_write, head);
    if ((err_model & ~err_prior) != 0) expected_events++;
  endtask

  task automatic model_gate_rules(input bit read_rise, input bit write_rise, output bit expect_read,
                                  output bit expect_write, output int head);
    expect_read = 0;
    expect_write = 0;
    head = model_head();
    if (halted_model) begin
      count_ignored_model += read_rise + write_rise;
      return;
    end
    if (read_rise && write_rise) begin
      count_ignored_model += 2;
      err_model[ERR_GATE_CONFLICT] = 1;
      model_gate_halt();
      return;
    end
    if (write_rise) begin
      if (head >= 0 && model_queue[head].opcode == OP_WRITE) begin
        if (wrf_seq_cw_ready) begin
          expect_write = 1;
          model_queue[head].started = 1;
        end else begin
          err_model[ERR_WRITE_UNDERRUN] = 1;
          model_close_unwritten(head, ST_WRITE_UNDERRUN);
        end
      end else begin
        count_ignored_model++;
        err_model[(head>=0&&model_queue[head].opcode==OP_READ)?ERR_GATE_TYPE : ERR_GATE_EMPTY] = 1;
        model_gate_halt();
      end
      return;
    end
    if (read_rise) begin
      if (replay_running()) err_model[ERR_GATE_CONFLICT] = 1;
      else if (head < 0 || model_queue[head].opcode == OP_REDECODE) err_model[ERR_GATE_EMPTY] = 1;
      else if (model_queue[head].opcode == OP_WRITE) err_model[ERR_GATE_TYPE] = 1;
      else if (!sched_seq_admit) err_model[ERR_OVERFLOW] = 1;
      else begin
        expect_read = 1;
        model_queue[head].started = 1;
        start_pending = 1;
        return;
      end
      count_ignored_model++;
      model_gate_halt();
    end
  endtask

  task automatic model_gate_halt();
    model_halt();
    for (int index = 0; index < model_queue.size(); index++)
      if (!model_queue[index].started && !model_queue[index].closed)
        model_close_unwritten(index, ST_FLUSHED);
  endtask

  task automatic check_read_start(input int head, input bit replay, input logic [SLOT_W-1:0] slot);
    check(seq_rx_start, "read start missing at E+1");
    if (head < 0) return;
    check(seq_rx_cmd.lba == model_queue[head].lba, "read start LBA");
    check(seq_rx_cmd.seed == model_queue[head].seed, "read start seed");
    check(seq_rx_cmd.capture == model_queue[head].capture, "read start capture flag");
    check(seq_rx_cmd.replay == replay, "read start replay flag");
    check(seq_rx_cmd.slot == slot, "read start slot");
    check(seq_rx_profile == expected_profile(model_queue[head].zone), "read profile copy");
  endtask

  int starts_on_time = 0;

  task automatic model_write_done(input logic [47:0] lba);
    int head;
    head = -1;
    foreach (model_queue[index])
      if (model_queue[index].started && model_queue[index].opcode == OP_WRITE &&
          model_queue[index].lba == lba)
        head = index;
    if (head < 0 || model_queue[head].done) return;
    model_queue[head].done   = 1;
    model_queue[head].status = wrf_seq_done_short ? ST_WRITE_SHORT : ST_OK;
    if (wrf_seq_done_short) begin
      if (!err_model[ERR_WRITE_SHORT]) expected_events++;
      err_model[ERR_WRITE_SHORT] = 1;
    end
  endtask

  task automatic gate(input bit read_rise, input bit write_rise, input int hold = WRITE_CYCLES + 10,
                      input bit release_gate = 1);
    bit expect_read;
    bit expect_write;
    int head;
    int waited;
    logic [SLOT_W-1:0] slot;
    logic [47:0] write_lba;
    // Commands accepted in the last cycles before a gate are not yet visible
    // to it, so the stream pauses around the gate.
    cmd_hold = 1;
    repeat (GATE_QUIET) @(negedge clk);
    if (write_rise) while (cycle - last_drop_cycle < 6) @(negedge clk);
    @(negedge clk);
    total_gates++;
    if (read_rise) read_gate = 1'b1;
    if (write_rise) write_gate = 1'b1;
    @(posedge clk);  // E
    @(negedge clk);
    #1;
    check(!seq_rx_start && !seq_wrf_start, "start before E+1");
    model_gate(read_rise, write_rise, expect_read, expect_write, head);
    slot = sched_seq_slot;
    @(posedge clk);  // E+1
    @(negedge clk);
    cmd_hold = 0;
    check(seq_wrf_start == expect_write, $sformatf("write start at E+1 expected %0d", expect_write
          ));
    check(expect_read || !seq_rx_start, "unexpected read start");
    if (expect_read) check_read_start(head, 0, slot);
    if (expect_write) begin
      write_lba = model_queue[head].lba;
      check(seq_wrf_precomp == expected_profile(model_queue[head].zone).precomp,
            "write precompensation copy");
      expected_writes.push_back(model_queue[head].lba[31:0]);
    end
    if ((expect_read && seq_rx_start) || (expect_write && seq_wrf_start)) starts_on_time++;
    waited = 0;
    while (waited < hold) begin
      @(negedge clk);
      waited++;
      if (expect_write && wrf_seq_done) model_write_done(write_lba);
    end
    if (release_gate) begin
      read_gate  = 1'b0;
      write_gate = 1'b0;
    end
    if (expect_write) begin
      waited = 0;
      while (write_active && waited < 200) begin
        @(negedge clk);
        waited++;
        if (wrf_seq_done) model_write_done(write_lba);
      end
      if (wrf_seq_done) model_write_done(write_lba);
      check(!write_active, "write did not finish");
    end
    repeat (20) @(negedge clk);
  endtask

  // REDECODE start judged on a sector pulse
  function automatic bit model_replay(input int head);
    bit start;
    start = !halted_model && head >= 0 && model_queue[head].opcode == OP_REDECODE &&
        !receiver_running() && !replay_running() && sched_seq_admit;
    if (start) begin
      model_queue[head].started = 1;
      start_pending = 1;
      replay_pending = 1;
    end
    return start;
  endfunction

  // Sector pulse for REDECODE starts
  task automatic pulse_sector();
    bit expect_replay;
    int head;
    logic [SLOT_W-1:0] slot;
    cmd_hold = 1;
    repeat (GATE_QUIET) @(negedge clk);
    @(negedge clk);
    sector_pulse = 1'b1;
    @(negedge clk);
    #1;
    sector_pulse = 1'b0;
    count_sectors_model++;
    head = model_head();
    expect_replay = model_replay(head);
    slot = sched_seq_slot;
    @(negedge clk);
    cmd_hold = 0;
    check(seq_rx_start == expect_replay, $sformatf("replay start expected %0d", expect_replay));
    if (expect_replay) check_read_start(head, 1, slot);
    repeat (20) @(negedge clk);
  endtask

  // Sector pulse and read gate with their sampling edges lag cycles apart,
  // the gate later for a positive lag. Each is judged in the cycle after its
  // sampling edge, a gate before a pulse of the same cycle, and a start
  // leaves its flop one edge later.
  task automatic pulse_with_gate(input int lag, input int hold = 40);
    int pulse_step;
    int gate_step;
    int last_step;
    bit expect_start[];
    bit expect_replay[];
    int start_head[];
    logic [SLOT_W-1:0] start_slot[];
    cmd_hold = 1;
    repeat (GATE_QUIET) @(negedge clk);
    pulse_step = (lag < 0) ? -lag : 0;
    gate_step = (lag < 0) ? 0 : lag;
    last_step = ((pulse_step > gate_step) ? pulse_step : gate_step) + 2;
    expect_start = new[last_step + 1];
    expect_replay = new[last_step + 1];
    start_head = new[last_step + 1];
    start_slot = new[last_step + 1];
    total_gates++;
    for (int step = 0; step <= last_step; step++) begin
      bit expect_read;
      bit expect_write;
      int head;
      @(negedge clk);
      #1;
      if (step == pulse_step) sector_pulse = 1'b1;
      if (step == pulse_step + 1) sector_pulse = 1'b0;
      if (step == gate_step) read_gate = 1'b1;

      check(seq_rx_start == expect_start[step], $sformatf(
            "lag %0d step %0d: start %0d, expected %0d", lag, step, seq_rx_start, expect_start[step]
            ));
      if (expect_start[step] && seq_rx_start)
        check_read_start(start_head[step], expect_replay[step], start_slot[step]);

      if (step == gate_step + 1) begin
        model_gate(1, 0, expect_read, expect_write, head);
        if (expect_read && step < last_step) begin
          expect_start[step+1] = 1;
          start_head[step+1]   = head;
          start_slot[step+1]   = sched_seq_slot;
        end
      end else if (step == pulse_step + 1) begin
        head = model_head();
        if (model_replay(head) && step < last_step) begin
          expect_start[step+1]  = 1;
          expect_replay[step+1] = 1;
          start_head[step+1]    = head;
          start_slot[step+1]    = sched_seq_slot;
        end
      end
      if (step == pulse_step + 1) count_sectors_model++;
    end
    cmd_hold = 0;
    repeat (hold) @(negedge clk);
    read_gate = 1'b0;
    repeat (20) @(negedge clk);
  endtask

  // Mark reads done in the model when the partner reports them
  always @(posedge clk) begin
    if (rst_n && sched_seq_cpl_valid && seq_sched_cpl_ready) begin
      // The tag is not part of the model, so the LBA of the job identifies the command
      for (int index = 0; index < model_queue.size(); index++) begin
        if (model_queue[index].started && !model_queue[index].done &&
            model_queue[index].opcode != OP_WRITE &&
            model_queue[index].lba == lba_of_report(
                sched_seq_cpl.tag
            )) begin
          model_queue[index].done   = 1;
          model_queue[index].status = read_plan[model_queue[index].lba].status;
          break;
        end
      end
    end
  end

  logic [47:0] tag_lba[CMD_QUEUE_DEPTH];
  always @(posedge clk) if (rst_n && seq_rx_start) tag_lba[seq_rx_cmd.tag] <= seq_rx_cmd.lba;
  function automatic logic [47:0] lba_of_report(input logic [CMD_TAG_W-1:0] tag);
    return tag_lba[tag];
  endfunction

  // Checkpoint: let everything finish, then compare streams and registers
  // Wait until the partners and both streams have been idle for a while
  task automatic settle(input int quiet_cycles = 200);
    int quiet;
    int waited;
    wait_sent();
    quiet  = 0;
    waited = 0;
    while (quiet < quiet_cycles && waited < 50000) begin
      @(negedge clk);
      waited++;
      if (read_jobs.size() != 0 || data_lba.size() != 0 || sched_seq_data_valid ||
          seq_hif_cpl_valid || seq_wrf_data_valid || write_active || cmd_busy)
        quiet = 0;
      else quiet++;
    end
    check(quiet >= quiet_cycles, "traffic did not settle");
    model_retire();
  endtask

  task automatic compare_streams(input string label);
    check(received_cpl.size() == expected_cpl.size(), $sformatf(
          "%s: %0d completions received, %0d expected",
          label,
          received_cpl.size(),
          expected_cpl.size()
          ));
    for (int index = 0; index < received_cpl.size() && index < expected_cpl.size(); index++) begin
      check(received_cpl[index].size() == expected_cpl[index].size(), $sformatf(
            "%s: completion %0d has %0d beats, expected %0d",
            label,
            index,
            received_cpl[index].size(),
            expected_cpl[index].size()
            ));
      if (received_cpl[index].size() == expected_cpl[index].size())
        for (int beat = 0; beat < received_cpl[index].size(); beat++)
        if (received_cpl[index][beat] !== expected_cpl[index][beat]) begin
          check(0, $sformatf(
                "%s: completion %0d beat %0d got %032h expected %032h",
                label,
                index,
                beat,
                received_cpl[index][beat],
                expected_cpl[index][beat]
                ));
          break;
        end
    end
    received_cpl = {};
    expected_cpl = {};
    foreach (expected_drop_order[order]) expected_drops.push_back(expected_drop_order[order]);
    expected_drop_order.delete();
    check(dropped_writes == expected_drops, $sformatf(
          "%s: %0d codewords dropped, %0d expected",
          label,
          dropped_writes.size(),
          expected_drops.size()
          ));
    check(started_writes == expected_writes, $sformatf(
          "%s: %0d codewords written, %0d expected",
          label,
          started_writes.size(),
          expected_writes.size()
          ));
    if (dropped_writes != expected_drops)
      for (int index = 0; index < dropped_writes.size() || index < expected_drops.size(); index++)
        $display(
            "  drop %0d: got %08h expected %08h",
            index,
            (index < dropped_writes.size()) ? dropped_writes[index] : 32'hX,
            (index < expected_drops.size()) ? expected_drops[index] : 32'hX
        );
    dropped_writes  = {};
    expected_drops  = {};
    started_writes  = {};
    expected_writes = {};
  endtask

  task automatic compare_registers(input string label);
    logic [31:0] status;
    int unstarted;
    reg_expect(REG_ERR_STATUS, 32'(err_model));
    reg_expect(REG_CNT_GATE_IGNORED, count_ignored_model);
    reg_expect(REG_CNT_FLUSHED, count_flushed_model);
    reg_expect(REG_CNT_EPOCH_DROP, count_epoch_drop_model);
    reg_expect(REG_CNT_SECTORS, count_sectors_model);
    check(seen_events == expected_events, $sformatf(
          "%s: %0d error events, %0d expected", label, seen_events, expected_events));
    status = 32'(halted_model) | (32'(model_queue.size()) << 4) | (32'(epoch_model % 4) << 16);
    reg_access(REG_CH_STATUS, 0, 0, 4'hF);
    check((last_rdata & 32'h0003_01F1) == status, $sformatf(
          "%s: CH_STATUS 0x%08h expected 0x%08h", label, last_rdata, status));
  endtask

  task automatic checkpoint(input string label);
    settle();
    compare_streams(label);
    compare_registers(label);
    $display("[%0d] checkpoint %s: %0d checks, %0d errors", cycle, label, checks, errors);
  endtask

  // Restart with the command stream idle, so the model sees it in the same order
  // A WRITE can wait for a codeword buffer held by commands that only a
  // restart lets run, so the wait before a restart is bounded.
  task automatic restart_queue();
    wait_sent(0, 3000);
    cmd_hold = 1;
    repeat (4) @(negedge clk);
    reg_write(REG_CH_CTRL, 32'h1);
    cmd_hold = 0;
  endtask

  // Host reset: the host side empties its FIFOs, so a packet in flight is cut
  task automatic host_reset(input int cycles = 6);
    int waited;
    sched_hold = 1;
    repeat (10) @(negedge clk);
    waited = 0;
    do begin
      @(negedge clk);
      model_retire();
      waited++;
    end while (waited < 5000 &&
               (received_cpl.size() != expected_cpl.size() || partial_cpl.size() != 0 ||
                data_lba.size() != 0 || sched_seq_data_valid || seq_hif_cpl_valid));
    @(negedge clk);
    if (verbose)
      $display(
          "[%0d] host reset after %0d cycles, %0d received, %0d expected",
          cycle,
          waited,
          received_cpl.size(),
          expected_cpl.size()
      );
    hif_seq_host_reset = 1'b1;
    total_host_resets++;
    cmd_abort  = 1;
    send_beats = {};
    @(posedge clk);
    // model: drop unstarted commands, advance the epoch
    for (int index = 0; index < model_queue.size(); index++) begin
      if (!model_queue[index].started) begin
        if (!model_queue[index].closed) model_close_unwritten(index, ST_FLUSHED);
        model_queue[index].packet_done = 1;
      end
    end
    if (model_parse == M_DATA) model_queue[model_current].write_good = 0;
    model_parse = M_DESC;
    epoch_model++;
    partial_cpl = {};
    repeat (cycles) @(negedge clk);
    hif_seq_host_reset = 1'b0;
    cmd_abort = 0;
    sched_hold = 0;
    repeat (4) @(negedge clk);
  endtask

  // Directed tests
  task automatic test_registers();
    logic [11:0] addr;
    $display("test: register reset values and access");
    // reset values of every mapped channel register
    reg_expect(REG_CH_CTRL, 0);
    reg_expect(REG_CH_STATUS, 0);
    reg_expect(REG_ERR_STATUS, 0);
    reg_expect(REG_DRIVE_KEY_LO, 0);
    reg_expect(REG_DRIVE_KEY_HI, 0);
    reg_expect(REG_CNT_GATE_IGNORED, 0);
    reg_expect(REG_CNT_FLUSHED, 0);
    reg_expect(REG_CNT_EPOCH_DROP, 0);
    reg_expect(REG_CNT_SECTORS, 0);
    for (int zone = 0; zone < ZONES; zone++)
      for (int word = 0; word < PROFILE_WORDS; word++)
        reg_expect(12'h400 + 12'(zone * 128 + word * 4), profile_reset_word(word));
    // unmapped and misaligned
    reg_expect(12'h124, 0, 1);
    reg_expect(12'h3FC, 0, 1);
    reg_expect(12'h46C, 0, 1);
    reg_expect(12'h47C, 0, 1);
    reg_expect(12'h105, 0, 1);
    reg_expect(12'h402, 0, 1);
    reg_expect(12'h000, 0, 1);
    // adaptation range is forwarded
    reg_access(12'h800, 0, 0, 4'hF);
    check(last_slverr && last_rdata == {20'hADA97, 12'h800}, "forward read 0x800");
    reg_access(12'hFFC, 1, 32'h1234, 4'hF);
    check(last_slverr && last_rdata == {20'hADA97, 12'hFFC}, "forward write 0xFFC");
    // writes with byte strobes
    for (int trial = 0; trial < 300; trial++) begin
      int zone;
      int word;
      zone = $urandom_range(0, ZONES - 1);
      word = $urandom_range(0, PROFILE_WORDS - 1);
      addr = 12'h400 + 12'(zone * 128 + word * 4);
      reg_write(addr, $urandom, 4'($urandom_range(0, 15)));
      reg_expect(addr, profile_model[zone][word]);
    end
    reg_write(REG_DRIVE_KEY_LO, 32'hFFFF_FFFF, 4'b0101);
    reg_expect(REG_DRIVE_KEY_LO, key_model[31:0]);
    reg_write(REG_DRIVE_KEY_HI, 32'h1234_5678, 4'b1110);
    reg_expect(REG_DRIVE_KEY_HI, key_model[63:32]);
    // read-only registers ignore writes without error
    reg_write(REG_CNT_SECTORS, 32'hFFFF_FFFF);
    check(!last_slverr, "write to a read-only register gives no error");
    reg_expect(REG_CNT_SECTORS, 0);
    reg_write(REG_CH_STATUS, 32'hFFFF_FFFF);
    reg_expect(REG_CH_STATUS, 0);
    reg_write(REG_CH_CTRL, 32'h0);
    reg_expect(REG_CH_CTRL, 0);
  endtask

  task automatic test_reads_and_writes();
    $display("test: read and write starts, completions");
    reg_write(REG_DRIVE_KEY_LO, 32'hC0FF_EE01);
    reg_write(REG_DRIVE_KEY_HI, 32'h0BAD_F00D);
    send_read(16'h0101, 48'h0000_1000_0001, 3, 1);
    send_write(16'h0102, 48'h0000_0000_2002, 5);
    send_read(16'h0103, 48'h0000_0000_3003, 1, 0, ST_CRC_FAIL);
    send_read(16'h0104, 48'h0000_0000_4004, 7, 0, ST_DECODE_FAIL);
    wait_sent();
    repeat (ENCODE_CYCLES + 10) @(negedge clk);
    gate(1, 0);
    gate(0, 1);
    gate(1, 0);
    gate(1, 0);
    checkpoint("reads and writes");
  endtask

  task automatic test_parser_errors();
    logic [127:0] desc;
    $display("test: parser errors");
    // bad opcode, reserved bits, capture on a non-read, wrong lengths
    send_command(descriptor(4'h0, 16'h0201, 48'h201, 0), 0, 48'h201);
    restart_queue();
    wait_sent();
    restart_queue();
    send_command(descriptor(4'h7, 16'h0202, 48'h202, 0), 0, 48'h202);
    wait_sent();
    restart_queue();
    desc = descriptor(OP_READ, 16'h0203, 48'h203, 0);
    desc[6] = 1'b1;
    send_command(desc, 0, 48'h203);
    wait_sent();
    restart_queue();
    desc = descriptor(OP_READ, 16'h0204, 48'h204, 0);
    desc[13] = 1'b1;
    send_command(desc, 0, 48'h204);
    wait_sent();
    restart_queue();
    desc = descriptor(OP_READ, 16'h0205, 48'h205, 0);
    desc[100] = 1'b1;
    send_command(desc, 0, 48'h205);
    wait_sent();
    restart_queue();
    send_command(descriptor(OP_WRITE, 16'h0206, 48'h206, 0, 1), USER_BEATS, 48'h206);
    wait_sent();
    restart_queue();
    send_command(descriptor(OP_REDECODE, 16'h0207, 48'h207, 0, 1), 0, 48'h207);
    wait_sent();
    restart_queue();
    // READ with data beats after it, REDECODE likewise
    send_command(descriptor(OP_READ, 16'h0208, 48'h208, 0), 3, 48'h208);
    wait_sent();
    restart_queue();
    send_command(descriptor(OP_REDECODE, 16'h0209, 48'h209, 0), 1, 48'h209);
    wait_sent();
    restart_queue();
    // WRITE with last on the descriptor, early, and missing
    send_command(descriptor(OP_WRITE, 16'h020A, 48'h20A, 0), 0, 48'h20A);
    wait_sent();
    restart_queue();
    send_command(descriptor(OP_WRITE, 16'h020B, 48'h20B, 0), 100, 48'h20B);
    wait_sent();
    restart_queue();
    send_command(descriptor(OP_WRITE, 16'h020C, 48'h20C, 0), USER_BEATS + 3, 48'h20C);
    wait_sent();
    restart_queue();
    send_command(descriptor(OP_WRITE, 16'h020D, 48'h20D, 0), 1, 48'h20D);
    wait_sent();
    restart_queue();
    // a refused packet flushes only what follows it
    send_read(16'h0210, 48'h210);
    send_command(descriptor(4'h5, 16'h0211, 48'h211, 0), 0, 48'h211);
    send_read(16'h0212, 48'h212);
    send_write(16'h0213, 48'h213);
    wait_sent();
    gate(1, 0);  // ignored while halted
    restart_queue();
    gate(1, 0);  // starts 0x210
    checkpoint("parser errors");
  endtask

  task automatic test_backpressure();
    int blocked;
    $display("test: full queue backpressure");
    cpl_ready_percent = 0;
    for (int index = 0; index < CMD_QUEUE_DEPTH + 2; index++)
      send_read(16'h0300 + 16'(index), 48'h300 + 48'(index));
    repeat (300) @(negedge clk);
    check(model_queue.size() == CMD_QUEUE_DEPTH, $sformatf(
          "queue holds %0d entries, expected 16", model_queue.size()));
    blocked = 0;
    repeat (50) begin
      @(negedge clk);
      if (hif_seq_cmd_valid && !hif_seq_cmd_ready) blocked++;
    end
    check(blocked == 50, "ready held low while the queue is full");
    reg_access(REG_CH_STATUS, 0, 0, 4'hF);
    check(last_rdata[8:4] == 5'd16, "CH_STATUS shows 16 entries");
    for (int index = 0; index < 4; index++) gate(1, 0, 10);
    repeat (600) @(negedge clk);
    check(model_queue.size() == CMD_QUEUE_DEPTH, "entries stay until their completion is sent");
    cpl_ready_percent = 70;
    for (int index = 0; index < CMD_QUEUE_DEPTH - 2; index++) gate(1, 0, 10);
    checkpoint("backpressure");
  endtask

  task automatic test_write_cases();
    $display("test: write start, underrun and short");
    // underrun: the gate comes while the data is still streaming
    cmd_gap_max = 6;
    send_write(16'h0401, 48'h401);
    repeat (40) @(negedge clk);
    gate(0, 1);
    cmd_gap_max = 2;
    wait_sent();
    // short: the gate falls early
    send_write(16'h0402, 48'h402, 2);
    wait_sent();
    repeat (ENCODE_CYCLES + 10) @(negedge clk);
    gate(0, 1, 20);
    // full write, then back-to-back codewords
    send_write(16'h0403, 48'h403, 4);
    send_write(16'h0404, 48'h404, 6);
    wait_sent();
    repeat (ENCODE_CYCLES + 10) @(negedge clk);
    gate(0, 1);
    gate(0, 1);
    checkpoint("write cases");
  endtask

  task automatic test_gate_errors();
    $display("test: gate errors and halt");
    // write gate on an empty queue
    gate(0, 1);
    restart_queue();
    // read gate on an empty queue
    gate(1, 0);
    restart_queue();
    // read gate with a WRITE at the head
    send_write(16'h0501, 48'h501);
    send_read(16'h0502, 48'h502);
    wait_sent();
    repeat (ENCODE_CYCLES + 10) @(negedge clk);
    gate(1, 0);
    gate(1, 0);  // while halted
    gate(0, 1);  // while halted
    restart_queue();
    // write gate with a READ at the head, then commands accepted while halted
    send_read(16'h0503, 48'h503);
    wait_sent();
    gate(0, 1);
    send_read(16'h0504, 48'h504);
    send_write(16'h0505, 48'h505);
    wait_sent();
    restart_queue();
    // REDECODE at the head takes no gate
    send_redecode(16'h0506, 48'h506);
    wait_sent();
    gate(1, 0);
    restart_queue();
    // overflow
    send_read(16'h0507, 48'h507);
    wait_sent();
    sched_seq_admit = 1'b0;
    gate(1, 0);
    sched_seq_admit = 1'b1;
    restart_queue();
    // read gate during a replay
    send_redecode(16'h0508, 48'h508);
    send_read(16'h0509, 48'h509);
    wait_sent();
    pulse_sector();
    repeat (5) @(negedge clk);
    check(rx_seq_replay_busy, "replay running");
    gate(1, 0);
    restart_queue();
    // both gates together
    send_read(16'h050A, 48'h50A);
    wait_sent();
    gate(1, 1);
    restart_queue();
    checkpoint("gate errors");
  endtask

  task automatic test_redecode();
    $display("test: REDECODE start after the sector pulse");
    send_redecode(16'h0601, 48'h601, 2);
    send_read(16'h0602, 48'h602);
    wait_sent();
    // the receiver is busy: wait for the next pulse
    rx_hold = 60;
    pulse_sector();
    repeat (60) @(negedge clk);
    sched_seq_admit = 1'b0;
    pulse_sector();
    sched_seq_admit = 1'b1;
    pulse_sector();
    repeat (60) @(negedge clk);
    gate(1, 0);
    checkpoint("redecode");
  endtask

  task automatic test_pulse_meets();
    $display("test: read gate and sector pulse in nearby cycles");
    // REDECODE at the head and a READ behind it: the gate in the pulse's
    // cycle finds the REDECODE unstarted, later gates find it running
    for (int lag = 0; lag <= 3; lag++) begin
      send_redecode(16'(16'h0901 + 2 * lag), 48'(48'h901 + 2 * lag));
      send_read(16'(16'h0902 + 2 * lag), 48'(48'h902 + 2 * lag));
      wait_sent();
      pulse_with_gate(lag);
      check(halted_model, $sformatf("lag %0d: gate not ignored", lag));
      while (rx_seq_busy) @(negedge clk);
      restart_queue();
    end
    // READ at the head and a REDECODE behind it: a pulse just after the
    // read start finds the receiver busy
    for (int lag = -1; lag >= -3; lag--) begin
      send_read(16'(16'h0911 - 2 * lag), 48'(48'h911 - 2 * lag));
      send_redecode(16'(16'h0912 - 2 * lag), 48'(48'h912 - 2 * lag));
      wait_sent();
      pulse_with_gate(lag);
      check(!halted_model && model_head() >= 0 && model_queue[model_head()].opcode == OP_REDECODE,
            $sformatf("lag %0d: READ not started or REDECODE started", lag));
      repeat (60) @(negedge clk);
      pulse_sector();
      repeat (250) @(negedge clk);
    end
    checkpoint("pulse meets");
  endtask

  // REDECODE at the head and a READ behind it, with the replay flag's last
  // high cycle just before the read gate's sampling edge E, one cycle earlier
  // and two cycles earlier. The first two are conflicts, the third starts the
  // READ. gate() raises the gate GATE_QUIET + 1 negedges after it is called,
  // and the flag stays high for replay_hold - 1 more edges.
  task automatic test_replay_tail();
    $display("test: read gate at the end of a replay");
    for (int tail = 0; tail <= 2; tail++) begin
      send_redecode(16'(16'h0A01 + 2 * tail), 48'(48'hA01 + 2 * tail));
      send_read(16'(16'h0A02 + 2 * tail), 48'(48'hA02 + 2 * tail));
      wait_sent();
      pulse_sector();
      check(rx_seq_replay_busy, $sformatf("tail %0d: replay not running", tail));
      replay_hold = GATE_QUIET + 2 - tail;
      gate(1, 0, 40);
      check(halted_model == (tail < 2), $sformatf("tail %0d: gate ignored %0d", tail, halted_model
            ));
      if (halted_model) begin
        while (rx_seq_busy) @(negedge clk);
        restart_queue();
      end
      repeat (250) @(negedge clk);
    end
    checkpoint("replay tail");
  endtask

  task automatic test_host_reset();
    $display("test: host reset with a started write and queued commands");
    send_read(16'h0701, 48'h701);
    send_write(16'h0702, 48'h702);
    send_write(16'h0703, 48'h703);
    send_read(16'h0704, 48'h704);
    send_write(16'h0705, 48'h705);
    // 0x705 waits for a codeword buffer until the host reset cuts it
    wait_sent(0, 1500);
    repeat (ENCODE_CYCLES + 10) @(negedge clk);
    decode_max = 2000;
    decode_min = 600;
    gate(1, 0);
    fork
      gate(0, 1, WRITE_CYCLES + 10);
      begin
        repeat (20) @(negedge clk);
        host_reset();
      end
    join
    // a WRITE cut by the host reset in the middle of its data
    cmd_gap_max = 4;
    send_write(16'h0706, 48'h706);
    repeat (200) @(negedge clk);
    host_reset();
    cmd_gap_max = 2;
    decode_max  = 300;
    decode_min  = 20;
    // new commands reuse the same IDs
    send_read(16'h0701, 48'h1701);
    send_write(16'h0702, 48'h1702);
    wait_sent();
    repeat (ENCODE_CYCLES + 10) @(negedge clk);
    gate(1, 0);
    gate(0, 1);
    checkpoint("host reset");
  endtask

  // Requests that meet in one cycle. A register write commits in the cycle in
  // which its response appears, and the latency to it is measured first.
  int reg_latency;

  task automatic reg_request(input logic [11:0] addr, input logic [31:0] wdata);
    @(negedge clk);
    hif_seq_reg_req   = '{addr: addr, write: 1'b1, wdata: wdata, strb: 4'hF};
    hif_seq_reg_valid = 1'b1;
  endtask

  task automatic test_meets();
    longint handshake;
    bit expect_read;
    bit expect_write;
    int head;
    logic [7:0] err_before;
    logic [SLOT_W-1:0] slot;
    $display("test: requests that meet");
    reg_request(REG_CNT_SECTORS, 0);
    @(posedge clk);
    handshake = cycle;
    @(negedge clk);
    hif_seq_reg_valid = 1'b0;
    while (!seq_hif_rsp_valid) @(negedge clk);
    reg_latency = int'(cycle - handshake);
    $display("register write commits %0d cycle(s) after the request is taken", reg_latency);
    check(reg_latency >= 2, "register latency measured");
    repeat (4) @(negedge clk);

    // restart and gate in the same cycle: the gate is seen halted, the halt ends
    send_read(16'h0801, 48'h801);
    wait_sent();
    gate(0, 1);
    send_read(16'h0802, 48'h802);
    wait_sent();
    reg_request(REG_CH_CTRL, 1);
    repeat (reg_latency - 2) @(negedge clk);
    read_gate = 1'b1;
    @(negedge clk);
    #1;
    hif_seq_reg_valid = 1'b0;
    model_gate(1, 0, expect_read, expect_write, head);
    halted_model = 0;
    check(seq_hif_rsp_valid == 1'b0, "restart not yet committed at the gate decision");
    @(negedge clk);
    check(seq_hif_rsp_valid, "restart committed on the gate decision edge");
    check(!seq_rx_start, "gate in the restart cycle is ignored");
    repeat (10) @(negedge clk);
    read_gate = 1'b0;
    repeat (10) @(negedge clk);
    reg_access(REG_CH_STATUS, 0, 0, 4'hF);
    check(last_rdata[0] == 1'b0, "halt ended by the restart");

    // restart and packet in the same cycle: the packet runs normally
    gate(0, 1);
    wait_sent();
    cmd_hold = 1;
    repeat (4) @(negedge clk);
    reg_request(REG_CH_CTRL, 1);
    @(negedge clk);
    hif_seq_reg_valid = 1'b0;
    repeat (reg_latency - 2) @(negedge clk);
    read_plan[48'h803] = '{status: ST_OK, global_iters: 1, local_iters: 2, mark: 1, erasures: 3};
    hif_seq_cmd_valid  = 1'b1;
    hif_seq_cmd_data   = descriptor(OP_READ, 16'h0803, 48'h803, 0);
    hif_seq_cmd_last   = 1'b1;
    #1;
    // the model takes the restart before the packet of the same cycle
    halted_model = 0;
    check(hif_seq_cmd_ready, "descriptor taken in the restart cycle");
    @(negedge clk);
    hif_seq_cmd_valid = 1'b0;
    check(seq_hif_rsp_valid, "restart committed with the descriptor");
    cmd_hold = 0;
    repeat (10) @(negedge clk);
    gate(1, 0);

    // drive key write with a descriptor: the seed uses the old key
    cmd_hold = 1;
    repeat (4) @(negedge clk);
    reg_request(REG_DRIVE_KEY_LO, 32'h5555_AAAA);
    @(negedge clk);
    hif_seq_reg_valid = 1'b0;
    repeat (reg_latency - 2) @(negedge clk);
    read_plan[48'h804] = '{status: ST_OK, global_iters: 1, local_iters: 2, mark: 1, erasures: 3};
    hif_seq_cmd_valid  = 1'b1;
    hif_seq_cmd_data   = descriptor(OP_READ, 16'h0804, 48'h804, 0);
    hif_seq_cmd_last   = 1'b1;
    #1;
    check(hif_seq_cmd_ready, "descriptor taken in the key write cycle");
    @(negedge clk);
    hif_seq_cmd_valid = 1'b0;
    check(seq_hif_rsp_valid, "key committed with the descriptor");
    key_model[31:0] = 32'h5555_AAAA;
    cmd_hold = 0;
    repeat (10) @(negedge clk);
    gate(1, 0);

    // profile write with a read start: the copy takes the old value
    send_read(16'h0805, 48'h805, 4);
    wait_sent();
    cmd_hold = 1;
    repeat (GATE_QUIET) @(negedge clk);
    reg_request(12'h400 + 12'(4 * 128) + 12'(PRF_LLR_SCALE), 32'h7E);
    repeat (reg_latency - 2) @(negedge clk);
    read_gate = 1'b1;
    @(negedge clk);
    #1;
    hif_seq_reg_valid = 1'b0;
    model_gate(1, 0, expect_read, expect_write, head);
    slot = sched_seq_slot;
    @(negedge clk);
    check(seq_hif_rsp_valid, "profile write committed on the start edge");
    check(expect_read, "model expects the read to start");
    if (expect_read) check_read_start(head, 0, slot);
    profile_model[4][25] = 32'h7E;
    cmd_hold = 0;
    repeat (10) @(negedge clk);
    read_gate = 1'b0;
    repeat (10) @(negedge clk);

    // W1C of ERR_STATUS and a new gate error on the same bit: the bit stays
    reg_write(REG_ERR_STATUS, 32'h0, 4'hF);
    gate(0, 1);  // empty queue: GATE_EMPTY and HALTED
    restart_queue();
    cmd_hold = 1;
    repeat (GATE_QUIET) @(negedge clk);
    reg_request(REG_ERR_STATUS, 32'hFF);
    repeat (reg_latency - 2) @(negedge clk);
    write_gate = 1'b1;
    @(negedge clk);
    #1;
    hif_seq_reg_valid = 1'b0;
    err_before = err_model;
    err_model = '0;
    model_gate(0, 1, expect_read, expect_write, head);
    // both bits were set before, so the DUT raises no new event
    if ((err_model & ~err_before) == 0) expected_events--;
    @(negedge clk);
    check(seq_hif_rsp_valid, "W1C committed on the gate decision edge");
    cmd_hold = 0;
    repeat (10) @(negedge clk);
    write_gate = 1'b0;
    repeat (10) @(negedge clk);
    reg_expect(REG_ERR_STATUS, 32'(err_model));
    check(err_model[ERR_GATE_EMPTY] && err_model[ERR_HALTED], "bits set again by the gate");
    restart_queue();
    checkpoint("meets");
  endtask

  // Random traffic
  task automatic test_random(input int operations);
    int lba_next;
    int id_next;
    $display("test: random traffic, %0d operations", operations);
    lba_next = 'h10000;
    id_next  = 'h1000;
    for (int step = 0; step < operations; step++) begin
      int choice;
      choice = $urandom_range(0, 99);
      if (choice < 20) begin
        send_read(16'(id_next), 48'(lba_next), $urandom_range(0, 7), $urandom_range(0, 1),
                  ($urandom_range(0, 3) == 0) ? 4'($urandom_range(1, 5)) : ST_OK);
      end else if (choice < 32) begin
        send_write(16'(id_next), 48'(lba_next), $urandom_range(0, 7));
      end else if (choice < 36) begin
        send_redecode(16'(id_next), 48'(lba_next), $urandom_range(0, 7));
      end else if (choice < 38) begin
        logic [127:0] desc;
        desc = descriptor(4'($urandom_range(0, 15)), 16'(id_next), 48'(lba_next), 0,
                          $urandom_range(0, 1));
        if ($urandom_range(0, 1)) desc[127:80] = 48'($urandom);
        send_command(desc, $urandom_range(0, 1) ? 0 : $urandom_range(1, 258), 48'(lba_next));
      end else if (choice < 66) begin
        // mostly the gate or pulse that the head command wants
        int head;
        head = model_head();
        if (head < 0) begin
          gate(1, 0, 10);
        end else if (model_queue[head].opcode == OP_READ) begin
          sched_seq_admit = ($urandom_range(0, 19) != 0);
          gate(1, 0, $urandom_range(5, 40));
          sched_seq_admit = 1'b1;
        end else if (model_queue[head].opcode == OP_WRITE) begin
          int waited;
          waited = 0;
          if ($urandom_range(0, 9) != 0)
            while (!wrf_seq_cw_ready && waited < 1500) begin
              @(negedge clk);
              waited++;
            end
          gate(0, 1, $urandom_range(20, WRITE_CYCLES + 20));
        end else begin
          pulse_sector();
        end
      end else if (choice < 70) begin
        gate(1, 0, $urandom_range(5, 40));
      end else if (choice < 74) begin
        gate(0, 1, $urandom_range(20, WRITE_CYCLES + 20));
      end else if (choice < 75) begin
        gate(1, 1, 10);
      end else if (choice < 77) begin
        pulse_sector();
      end else if (choice < 78) begin
        pulse_with_gate($urandom_range(0, 6) - 3, $urandom_range(5, 40));
      end else if (choice < 84) begin
        repeat ($urandom_range(10, 300)) @(negedge clk);
      end else if (choice < 92) begin
        if (halted_model && $urandom_range(0, 3) != 0) restart_queue();
      end else if (choice < 95) begin
        int zone;
        int word;
        zone = $urandom_range(0, ZONES - 1);
        word = $urandom_range(0, PROFILE_WORDS - 1);
        reg_write(12'h400 + 12'(zone * 128 + word * 4), $urandom, 4'($urandom_range(0, 15)));
      end else if (choice < 96) begin
        wait_sent(0, 2000);
        cmd_hold = 1;
        repeat (4) @(negedge clk);
        reg_write(REG_DRIVE_KEY_LO, $urandom);
        cmd_hold = 0;
      end else if (choice < 97) begin
        wait_sent(0, 2000);
        repeat (ENCODE_CYCLES + 10) @(negedge clk);
        host_reset();
      end else begin
        repeat ($urandom_range(10, 300)) @(negedge clk);
      end
      lba_next++;
      id_next++;
      // most halts are ended soon, so that commands also run normally
      if (halted_model && $urandom_range(0, 2) != 0) begin
        repeat ($urandom_range(0, 200)) @(negedge clk);
        restart_queue();
      end
      if (choice < 39) begin
        repeat ($urandom_range(0, 30)) @(negedge clk);
      end
      if (step % 50 == 49) begin
        // let WRITE data and completions catch up before the next batch
        repeat (50) @(negedge clk);
      end
    end
    // Flush what is left, since WRITEs still queued can hold every codeword buffer
    restart_queue();
    gate(1, 1, 10);
    restart_queue();
    checkpoint("random");
  endtask

  initial begin
    int seed_value;
    if (!$value$plusargs("seed=%d", seed_value)) seed_value = 1;
    void'($urandom(seed_value));
    model_reset();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    test_registers();
    compare_registers("registers");
    test_reads_and_writes();
    test_parser_errors();
    test_write_cases();
    test_gate_errors();
    test_redecode();
    test_backpressure();
    test_meets();
    test_pulse_meets();
    test_replay_tail();
    test_host_reset();
    test_random(400);

    $display("gate starts seen one edge after the sampling edge: %0d", starts_on_time);
    $display(
        "activity: %0d gates, %0d read starts, %0d replay starts, %0d write starts, %0d drops, %0d short, %0d underrun, %0d bad, %0d flushed, %0d host resets, %0d epoch drops",
        total_gates, total_read_starts, total_replay_starts, total_write_starts, total_drops,
        total_short, total_underruns, total_bad, total_flushed, total_host_resets,
        count_epoch_drop_model);
    $display("kr_seq_tb: %0d checks, %0d errors, %0d commands retired", checks, errors,
             retired_total);
    if (errors == 0) $display("PASS");
    else $error("FAIL");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES * 4) @(posedge clk);
    $error("watchdog: test did not finish");
    $finish;
  end

endmodule
