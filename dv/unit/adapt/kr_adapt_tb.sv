// Adaptation unit bring-up testbench
module kr_adapt_tb;
  timeunit 1ps; timeprecision 1ps;

  import kr_pkg::*;

  localparam int CH_PERIOD = 2083;
  localparam int DEPTH = FULL_RATE_CYCLES;
  localparam int BINS = 16;
  localparam int WATCHDOG_CYCLES = 400_000;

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
  logic [LANES-1:0][EQ_W-1:0] eq_sample;
  logic adapt_valid;
  logic [LANES-1:0] adapt_decision;
  logic [LANES-1:0][EQ_W-1:0] adapt_error;
  logic tap_valid;
  logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] tap;

  kr_adapt #(
      .FIR_TAPS(12)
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
      .rx_seq_replay_busy    (replay_busy),
      .adapt_fe_replay_valid (replay_valid),
      .adapt_fe_replay_sample(replay_sample),
      .fe_eq_valid           (eq_valid),
      .fe_eq_sample          (eq_sample),
      .tr_adapt_valid        (adapt_valid),
      .tr_adapt_decision     (adapt_decision),
      .tr_adapt_error        (adapt_error),
      .adapt_fe_tap_valid    (tap_valid),
      .adapt_fe_tap          (tap)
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

  // Tap port stays idle
  always @(negedge clk) begin
    if (rst_n && (tap_valid !== 1'b0 || tap !== '0)) begin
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

    // Register map
    reg_read(A_CTRL, value);
    if (value !== '0) begin
      $error("ADAPT_CTRL reads 0x%08h", value);
      errors++;
    end
    check_status(0, 0, 0, 0, 0, "after reset");
    check_bins("after reset");
    expect_slverr(12'h808, 1'b0);
    expect_slverr(12'h808, 1'b1);
    expect_slverr(12'h8FC, 1'b0);
    expect_slverr(12'h940, 1'b0);
    expect_slverr(12'hA00, 1'b1);
    expect_slverr(12'hFFC, 1'b0);
    expect_slverr(12'h801, 1'b1);
    expect_slverr(12'h902, 1'b0);
    expect_slverr(12'h906, 1'b0);
    for (int n = 0; n < 20; n++) begin
      logic [11:0] addr = 12'h800 | 12'($urandom_range(12'h7FF));
      bit mapped = addr == A_CTRL || addr == A_STATUS ||
          (addr >= A_HIST0 && addr < A_HIST0 + 12'h40 && addr[1:0] == 2'b00);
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
    force dut.u_hist.count_q = {{(BINS - 6) {32'h0}}, 32'hFFFF_FFF0, {5{32'h0}}};
    @(negedge clk);
    release dut.u_hist.count_q;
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
    eq_sample = '0;
    adc_sample = '0;
    if (!$value$plusargs("test=%s", test)) test = "capture";
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    case (test)
      "capture": test_capture();
      "hist": test_hist();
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
