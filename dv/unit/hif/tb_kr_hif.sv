// Testbench for kr_hif. The smoke test covers host registers, one packet each
// way, channel register accesses through a simple responder, a channel reset
// in the middle of a packet in both directions, and a host reset. The reset
// tests (+test=host_stopped, +test=reset_order) take channel resets with
// clk_host stopped, short and repeated, and with a host reset among them, and
// +test=error_events raises channel errors as the channel leaves reset and
// while clk_host is stopped.
module tb_kr_hif;

  import kr_pkg::*;

  // Testbench processes update shared state with blocking assignments
  // verilator lint_off BLKSEQ
  // verilator lint_off PROCASSINIT

  localparam real HOST_HALF_NS = 2.083;
  localparam real CH_HALF_NS = 1.0415;
  localparam int unsigned APB_TIMEOUT = 400;
  localparam int unsigned WATCHDOG_NS = 200_000;

  // Clocks and resets
  logic clk_host = 1'b0;
  logic clk_ch = 1'b0;
  logic rst_host_n = 1'b1;
  logic rst_ch_n = 1'b1;

  // The host clock stops low while host_clock_stopped is set
  bit   host_clock_stopped = 1'b0;

  initial begin
    forever begin
      #(HOST_HALF_NS);
      if (!host_clock_stopped || clk_host) clk_host = ~clk_host;
    end
  end
  // A test moves clk_ch against clk_host by stretching one low phase. The
  // clock's own drift against clk_host, from rounding its half period to the
  // time precision, is under 0.1 ns over one reset test step.
  real ch_clock_slip_ns = 0.0;

  initial begin
    #0.37;
    forever begin
      #(CH_HALF_NS);
      clk_ch = ~clk_ch;
      if (!clk_ch && ch_clock_slip_ns > 0.0) begin
        #(ch_clock_slip_ns);
        ch_clock_slip_ns = 0.0;
      end
    end
  end

  // Device under test
  logic                      ch_core_rst_n;
  logic                      ch_port_rst_n;
  logic                      apb_psel = 1'b0;
  logic                      apb_penable = 1'b0;
  logic                      apb_pwrite = 1'b0;
  logic     [APB_ADDR_W-1:0] apb_paddr = '0;
  logic     [APB_DATA_W-1:0] apb_pwdata = '0;
  logic     [APB_STRB_W-1:0] apb_pstrb = '0;
  logic     [           2:0] apb_pprot = '0;
  logic     [APB_DATA_W-1:0] apb_prdata;
  logic                      apb_pready;
  logic                      apb_pslverr;
  logic     [    AXIS_W-1:0] cmd_axis_tdata = '0;
  logic                      cmd_axis_tvalid = 1'b0;
  logic                      cmd_axis_tready;
  logic                      cmd_axis_tlast = 1'b0;
  logic     [    AXIS_W-1:0] cpl_axis_tdata;
  logic                      cpl_axis_tvalid;
  logic                      cpl_axis_tready = 1'b0;
  logic                      cpl_axis_tlast;
  logic                      cpl_axis_tuser;
  logic                      irq;
  logic                      hif_seq_cmd_valid;
  logic                      hif_seq_cmd_ready = 1'b0;
  logic     [    AXIS_W-1:0] hif_seq_cmd_data;
  logic                      hif_seq_cmd_last;
  logic                      seq_hif_cpl_valid = 1'b0;
  logic                      seq_hif_cpl_ready;
  logic     [    AXIS_W-1:0] seq_hif_cpl_data = '0;
  logic                      seq_hif_cpl_last = 1'b0;
  logic                      hif_seq_reg_valid;
  logic                      seq_hif_reg_ready = 1'b0;
  reg_req_t                  hif_seq_reg_req;
  logic                      seq_hif_rsp_valid = 1'b0;
  reg_rsp_t                  seq_hif_rsp = '0;
  logic                      hif_seq_host_reset;
  logic                      seq_hif_error_event = 1'b0;

  kr_hif u_dut (
      .clk_host           (clk_host),
      .rst_host_n         (rst_host_n),
      .clk_ch             (clk_ch),
      .rst_ch_n           (rst_ch_n),
      .ch_core_rst_n      (ch_core_rst_n),
      .ch_port_rst_n      (ch_port_rst_n),
      .apb_psel           (apb_psel),
      .apb_penable        (apb_penable),
      .apb_pwrite         (apb_pwrite),
      .apb_paddr          (apb_paddr),
      .apb_pwdata         (apb_pwdata),
      .apb_pstrb          (apb_pstrb),
      .apb_pprot          (apb_pprot),
      .apb_prdata         (apb_prdata),
      .apb_pready         (apb_pready),
      .apb_pslverr        (apb_pslverr),
      .cmd_axis_tdata     (cmd_axis_tdata),
      .cmd_axis_tvalid    (cmd_axis_tvalid),
      .cmd_axis_tready    (cmd_axis_tready),
      .cmd_axis_tlast     (cmd_axis_tlast),
      .cpl_axis_tdata     (cpl_axis_tdata),
      .cpl_axis_tvalid    (cpl_axis_tvalid),
      .cpl_axis_tready    (cpl_axis_tready),
      .cpl_axis_tlast     (cpl_axis_tlast),
      .cpl_axis_tuser     (cpl_axis_tuser),
      .irq                (irq),
      .hif_seq_cmd_valid  (hif_seq_cmd_valid),
      .hif_seq_cmd_ready  (hif_seq_cmd_ready),
      .hif_seq_cmd_data   (hif_seq_cmd_data),
      .hif_seq_cmd_last   (hif_seq_cmd_last),
      .seq_hif_cpl_valid  (seq_hif_cpl_valid),
      .seq_hif_cpl_ready  (seq_hif_cpl_ready),
      .seq_hif_cpl_data   (seq_hif_cpl_data),
      .seq_hif_cpl_last   (seq_hif_cpl_last),
      .hif_seq_reg_valid  (hif_seq_reg_valid),
      .seq_hif_reg_ready  (seq_hif_reg_ready),
      .hif_seq_reg_req    (hif_seq_reg_req),
      .seq_hif_rsp_valid  (seq_hif_rsp_valid),
      .seq_hif_rsp        (seq_hif_rsp),
      .hif_seq_host_reset (hif_seq_host_reset),
      .seq_hif_error_event(seq_hif_error_event)
  );

  int unsigned errors = 0;

  task automatic check(input bit condition, input string what);
    if (!condition) begin
      $error("check failed: %s", what);
      errors++;
    end
  endtask

  // APB master
  task automatic apb_access(input bit write, input logic [APB_ADDR_W-1:0] addr,
                            input logic [APB_DATA_W-1:0] wdata, input logic [APB_STRB_W-1:0] strb,
                            output logic [APB_DATA_W-1:0] rdata, output bit slverr,
                            output int unsigned access_cycles);
    @(posedge clk_host);
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= write;
    apb_paddr   <= addr;
    apb_pwdata  <= wdata;
    apb_pstrb   <= write ? strb : '0;
    @(posedge clk_host);
    apb_penable <= 1'b1;
    access_cycles = 0;
    forever begin
      bit ready;
      @(negedge clk_host);
      ready  = apb_pready;
      rdata  = apb_prdata;
      slverr = apb_pslverr;
      @(posedge clk_host);
      access_cycles++;
      if (ready) break;
      if (access_cycles > APB_TIMEOUT) begin
        $error("APB access to %h never completed", addr);
        errors++;
        break;
      end
    end
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  // verilator lint_off UNUSEDSIGNAL
  // Plain reads and writes ignore the cycle count
  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] rdata,
                          output bit slverr);
    int unsigned cycles;
    apb_access(1'b0, addr, '0, '0, rdata, slverr, cycles);
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] wdata,
                           input logic [APB_STRB_W-1:0] strb, output bit slverr);
    logic [APB_DATA_W-1:0] unused;
    int unsigned cycles;
    apb_access(1'b1, addr, wdata, strb, unused, slverr, cycles);
  endtask
  // verilator lint_on UNUSEDSIGNAL

  task automatic expect_read(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value,
                             input string what);
    logic [APB_DATA_W-1:0] rdata;
    bit slverr;
    apb_read(addr, rdata, slverr);
    if (slverr || rdata !== value) begin
      $error("%s: read %h at %h, slverr %0d, expected %h", what, rdata, addr, slverr, value);
      errors++;
    end
  endtask

  // Command stream sender
  int unsigned cmd_handshakes = 0;

  always @(posedge clk_host) begin
    if (cmd_axis_tvalid && cmd_axis_tready) cmd_handshakes++;
  end

  // TVALID is written at most once per time step, because Verilator does not
  // keep the order of two such writes from one process
  task automatic send_cmd_beat(input logic [AXIS_W-1:0] data, input bit last);
    int unsigned gap;
    gap = $urandom_range(0, 2);
    if (gap != 0) begin
      cmd_axis_tvalid <= 1'b0;
      repeat (gap) @(posedge clk_host);
    end
    cmd_axis_tvalid <= 1'b1;
    cmd_axis_tdata  <= data;
    cmd_axis_tlast  <= last;
    forever begin
      bit ready;
      @(negedge clk_host);
      ready = cmd_axis_tready;
      @(posedge clk_host);
      if (ready) break;
    end
  endtask

  function automatic logic [AXIS_W-1:0] beat_value(input int unsigned packet,
                                                   input int unsigned beat);
    return {$urandom(), 32'(packet), 32'(beat), $urandom()};
  endfunction

  // Channel command receiver, a stand-in for the sequencer's parser
  logic [AXIS_W:0] ch_cmd_beats[$];

  always @(posedge clk_ch) begin
    hif_seq_cmd_ready <= ($urandom_range(0, 99) < 70);
    if (ch_core_rst_n && hif_seq_cmd_valid && hif_seq_cmd_ready) begin
      ch_cmd_beats.push_back({hif_seq_cmd_last, hif_seq_cmd_data});
    end
  end

  // Channel completion sender
  task automatic send_cpl_beat(input logic [AXIS_W-1:0] data, input bit last);
    @(posedge clk_ch);
    seq_hif_cpl_valid <= 1'b1;
    seq_hif_cpl_data  <= data;
    seq_hif_cpl_last  <= last;
    forever begin
      bit ready;
      @(negedge clk_ch);
      ready = seq_hif_cpl_ready;
      @(posedge clk_ch);
      if (ready) break;
    end
    seq_hif_cpl_valid <= 1'b0;
  endtask

  // Host completion receiver, with a ready pattern chosen by the test
  typedef enum int {
    READY_RANDOM,
    READY_LOW
  } ready_mode_e;

  ready_mode_e              cpl_ready_mode = READY_RANDOM;
  logic        [AXIS_W+1:0] host_cpl_beats                [$];

  always @(posedge clk_host) begin
    if (cpl_axis_tvalid && cpl_axis_tready) begin
      host_cpl_beats.push_back({cpl_axis_tuser, cpl_axis_tlast, cpl_axis_tdata});
    end
    cpl_axis_tready <= (cpl_ready_mode == READY_RANDOM) && ($urandom_range(0, 99) < 60);
  end

  // Register responder, a stand-in for the sequencer's register file
  logic        [APB_DATA_W-1:0] ch_regs               [logic [APB_ADDR_W-1:0]];
  int unsigned                  ch_reg_requests = 0;
  bit                           responder_hold = 1'b0;

  int unsigned                  rsp_delay = 0;
  bit                           rsp_pending = 1'b0;
  reg_rsp_t                     rsp_next;

  always @(posedge clk_ch) begin
    seq_hif_rsp_valid <= 1'b0;
    seq_hif_reg_ready <= !responder_hold && !rsp_pending && ($urandom_range(0, 99) < 50);
    if (!ch_core_rst_n) begin
      rsp_pending = 1'b0;
    end else if (rsp_pending) begin
      seq_hif_reg_ready <= 1'b0;
      if (rsp_delay == 0) begin
        seq_hif_rsp_valid <= 1'b1;
        seq_hif_rsp       <= rsp_next;
        rsp_pending = 1'b0;
      end else begin
        rsp_delay--;
      end
    end else if (hif_seq_reg_valid && seq_hif_reg_ready) begin
      reg_req_t request;
      request = hif_seq_reg_req;
      ch_reg_requests++;
      seq_hif_reg_ready <= 1'b0;
      rsp_next = '0;
      if (request.addr >= ADAPT_BASE) begin
        rsp_next.slverr = 1'b1;
      end else if (request.write) begin
        logic [APB_DATA_W-1:0] merged;
        merged = ch_regs.exists(request.addr) ? ch_regs[request.addr] : '0;
        for (int unsigned i = 0; i < APB_STRB_W; i++) begin
          if (request.strb[i]) merged[8*i+:8] = request.wdata[8*i+:8];
        end
        ch_regs[request.addr] = merged;
      end else begin
        rsp_next.rdata = ch_regs.exists(request.addr) ? ch_regs[request.addr] : '0;
      end
      rsp_pending = 1'b1;
      rsp_delay   = $urandom_range(0, 3);
    end
  end

  // Host reset as seen in the channel clock. We skip the first edge. The core
  // reset is decoded from flops and can be low from time zero, so the
  // simulator applies it only at that edge, and the values sampled there are
  // still power-up values.
  int unsigned host_reset_rises = 0;
  logic        host_reset_q = 1'b0;
  bit          ch_clock_started = 1'b0;

  always @(posedge clk_ch) begin
    if (ch_clock_started && hif_seq_host_reset && !host_reset_q) host_reset_rises++;
    host_reset_q <= hif_seq_host_reset;
    ch_clock_started <= 1'b1;
  end

  // Packet helpers
  task automatic send_cmd_packet(input int unsigned packet, input int unsigned beats,
                                 output logic [AXIS_W:0] sent[$]);
    sent = {};
    @(posedge clk_host);
    for (int unsigned i = 0; i < beats; i++) begin
      logic [AXIS_W-1:0] data;
      data = beat_value(packet, i);
      sent.push_back({i == beats - 1, data});
      send_cmd_beat(data, i == beats - 1);
    end
    cmd_axis_tvalid <= 1'b0;
  endtask

  task automatic wait_host(input int unsigned cycles);
    repeat (cycles) @(posedge clk_host);
  endtask

  task automatic expect_cmd_packet(input logic [AXIS_W:0] sent[$], input string what);
    int unsigned waited = 0;
    while (ch_cmd_beats.size() < sent.size() && waited < 200) begin
      wait_host(1);
      waited++;
    end
    if (ch_cmd_beats.size() < sent.size()) begin
      $error("%s: channel received %0d beats, expected %0d", what, ch_cmd_beats.size(),
             sent.size());
      errors++;
      ch_cmd_beats = {};
      return;
    end
    foreach (sent[i]) begin
      logic [AXIS_W:0] got;
      got = ch_cmd_beats.pop_front();
      check(got === sent[i], $sformatf("%s beat %0d", what, i));
    end
  endtask

  // Command beats accepted before the port closes after a channel reset
  bit          close_watch = 1'b0;
  bit          close_seen = 1'b0;
  int unsigned close_count = 0;

  always @(posedge clk_host) begin
    if (close_watch && !close_seen) begin
      if (cmd_axis_tvalid && cmd_axis_tready) close_count++;
      if (!rst_ch_n && !cmd_axis_tready) close_seen = 1'b1;
    end
  end

  // Smoke test
  task automatic run_smoke();
    logic [APB_DATA_W-1:0] rdata;
    logic [AXIS_W:0] sent[$];
    logic [AXIS_W:0] packet_b[$];
    logic [AXIS_W-1:0] cpl_c[$];
    bit slverr;
    int unsigned cycles;
    int unsigned accepted_before_close;

    // Host registers
    expect_read(REG_ID, BLOCK_ID, "ID");
    expect_read(REG_HOST_STATUS, 32'h0, "HOST_STATUS after reset");
    expect_read(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
    apb_access(1'b0, REG_ID, '0, '0, rdata, slverr, cycles);
    check(cycles == 2, $sformatf("host register answers after one wait state (%0d)", cycles));
    apb_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'b1111, slverr);
    check(!slverr, "IRQ_ENABLE write");
    expect_read(REG_IRQ_ENABLE, 32'h1F, "IRQ_ENABLE keeps its five bits");
    apb_write(REG_IRQ_ENABLE, 32'h0, 4'b1110, slverr);
    expect_read(REG_IRQ_ENABLE, 32'h1F, "IRQ_ENABLE write with byte 0 masked");
    apb_write(REG_CNT_CMD, 32'h1234, 4'b1111, slverr);
    check(!slverr, "write to a read-only register gives no error");
    expect_read(REG_CNT_CMD, 32'h0, "CNT_CMD unchanged by a write");
    apb_read(12'h002, rdata, slverr);
    check(slverr, "misaligned host access fails");
    apb_read(12'h020, rdata, slverr);
    check(slverr, "unmapped host address fails");
    apb_read(12'h106, rdata, slverr);
    check(slverr, "misaligned channel access fails");

    // Channel registers through the bridge
    apb_write(REG_DRIVE_KEY_LO, 32'hDEAD_BEEF, 4'b1111, slverr);
    check(!slverr, "channel register write");
    expect_read(REG_DRIVE_KEY_LO, 32'hDEAD_BEEF, "channel register read back");
    apb_read(ADAPT_BASE, rdata, slverr);
    check(slverr, "channel slverr is returned");
    check(ch_reg_requests == 3, $sformatf("three channel requests (%0d)", ch_reg_requests));

    // One packet each way
    send_cmd_packet(1, 5, sent);
    expect_cmd_packet(sent, "packet 1");
    expect_read(REG_CNT_CMD, 32'd1, "CNT_CMD after one packet");

    for (int unsigned i = 0; i < 3; i++) begin
      cpl_c.push_back(beat_value(100, i));
      send_cpl_beat(cpl_c[i], i == 2);
    end
    wait_host(30);
    check(host_cpl_beats.size() == 3, $sformatf(
          "three completion beats (%0d)", host_cpl_beats.size()));
    foreach (host_cpl_beats[i]) begin
      check(host_cpl_beats[i] === {1'b0, i == 2, cpl_c[i]}, $sformatf("completion beat %0d", i));
    end
    host_cpl_beats = {};
    expect_read(REG_CNT_CPL, 32'd1, "CNT_CPL after one packet");
    expect_read(REG_IRQ_STATUS, 32'h1 << IRQ_CPL, "CPL interrupt");
    check(irq, "irq line with CPL enabled");
    apb_write(REG_IRQ_STATUS, 32'h1 << IRQ_CPL, 4'b0001, slverr);
    expect_read(REG_IRQ_STATUS, 32'h0, "CPL cleared by W1C");
    wait_host(2);
    check(!irq, "irq line low after clear");

    // Channel error event
    @(posedge clk_ch);
    seq_hif_error_event <= 1'b1;
    @(posedge clk_ch);
    seq_hif_error_event <= 1'b0;
    wait_host(10);
    expect_read(REG_IRQ_STATUS, 32'h1 << IRQ_CH_ERROR, "CH_ERROR interrupt");
    apb_write(REG_IRQ_STATUS, 32'hFF, 4'b0001, slverr);

    // Channel reset in the middle of a command and a completion packet
    cpl_c = {};
    fork
      begin
        for (int unsigned i = 0; i < 6; i++) begin
          cpl_c.push_back(beat_value(200, i));
          send_cpl_beat(cpl_c[i], i == 5);
        end
      end
      begin
        wait (host_cpl_beats.size() == 2);
        cpl_ready_mode = READY_LOW;
      end
    join_any
    wait (cpl_ready_mode == READY_LOW);
    wait_host(10);

    close_count = 0;
    close_seen  = 1'b0;
    close_watch = 1'b1;
    fork
      begin
        send_cmd_packet(2, 10, sent);
      end
      begin
        int unsigned start;
        start = cmd_handshakes;
        wait (cmd_handshakes == start + 4);
        #1.3;
        rst_ch_n = 1'b0;
        #0.1;
        check(!ch_port_rst_n, "write driver reset follows the raw channel reset at once");
        wait (close_seen);
        wait_host(2);
        check(!ch_core_rst_n, "channel core in reset within four host cycles");
        apb_read(REG_DRIVE_KEY_LO, rdata, slverr);
        check(slverr, "channel access fails while the channel is down");
        expect_read(REG_HOST_STATUS, 32'h3, "HOST_STATUS while the channel is down");
        wait_host(6);
        rst_ch_n = 1'b1;
      end
    join
    accepted_before_close = close_count;
    disable fork;
    cpl_ready_mode = READY_RANDOM;

    send_cmd_packet(3, 3, packet_b);
    wait_host(40);

    // The channel saw some head of packet 2, then packet 3 whole
    begin
      int unsigned head;
      head = 0;
      while (ch_cmd_beats.size() > packet_b.size()) begin
        logic [AXIS_W:0] got;
        got = ch_cmd_beats.pop_front();
        check(got === sent[head] && !got[AXIS_W], $sformatf("head of cut packet, beat %0d", head));
        head++;
      end
      check(head <= accepted_before_close, "no beat after the close reached the channel");
    end
    expect_cmd_packet(packet_b, "packet after the channel reset");
    expect_read(REG_CNT_IN_DROP, 32'(10 - accepted_before_close), "CNT_IN_DROP");
    expect_read(REG_CNT_CMD, 32'd2, "CNT_CMD skips the packet whose TLAST was dropped");

    // Completion: a head of the packet, ending with the beat that was on
    // offer, then the closing beat
    check(host_cpl_beats.size() >= 2 && host_cpl_beats.size() <= 6, $sformatf(
          "cut packet length (%0d)", host_cpl_beats.size()));
    for (int unsigned i = 0; i + 1 < host_cpl_beats.size(); i++) begin
      check(host_cpl_beats[i] === {2'b00, cpl_c[i]}, $sformatf("cut packet beat %0d", i));
    end
    if (host_cpl_beats.size() > 0) begin
      check(host_cpl_beats[$] === {2'b11, {AXIS_W{1'b0}}}, "closing beat");
    end
    host_cpl_beats = {};
    expect_read(REG_CNT_OUT_CUT, 32'd1, "CNT_OUT_CUT");
    expect_read(REG_IRQ_STATUS,
                (32'h1 << IRQ_CH_DOWN) | (32'h1 << IRQ_OUT_CUT) | (32'h1 << IRQ_IN_DROP) |
                    (32'h1 << IRQ_CPL),
                "interrupts after the channel reset");
    expect_read(REG_HOST_STATUS, 32'h0, "HOST_STATUS after the channel is back");

    // Both ways work again
    for (int unsigned i = 0; i < 2; i++) begin
      cpl_c[i] = beat_value(300, i);
      send_cpl_beat(cpl_c[i], i == 1);
    end
    wait_host(30);
    check(host_cpl_beats.size() == 2, "completion after the channel reset");
    if (host_cpl_beats.size() == 2) begin
      check(host_cpl_beats[0] === {2'b00, cpl_c[0]} && host_cpl_beats[1] === {2'b01, cpl_c[1]},
            "completion data after the channel reset");
    end
    host_cpl_beats = {};
    apb_write(REG_DRIVE_KEY_HI, 32'h0BAD_F00D, 4'b1111, slverr);
    expect_read(REG_DRIVE_KEY_HI, 32'h0BAD_F00D, "channel register after the channel reset");

    // A channel access in flight when the channel goes down fails, and the
    // request is not replayed after the reset
    begin
      int unsigned requests_before;
      bit          access_done;
      requests_before = ch_reg_requests;
      responder_hold = 1'b1;
      access_done = 1'b0;
      fork
        begin
          apb_write(REG_DRIVE_KEY_HI, 32'h5555_AAAA, 4'b1111, slverr);
          access_done = 1'b1;
        end
        begin
          wait_host(12);
          check(!access_done, "access waits for the stalled channel");
          rst_ch_n = 1'b0;
          wait_host(10);
          check(access_done, "access in flight completed while the channel is down");
          rst_ch_n = 1'b1;
        end
      join
      check(slverr, "access in flight fails with PSLVERR");
      responder_hold = 1'b0;
      wait_host(40);
      expect_read(REG_DRIVE_KEY_HI, 32'h0BAD_F00D, "aborted write never reaches the channel");
      check(ch_reg_requests == requests_before + 1, $sformatf(
            "only the new read reached the channel (%0d)", ch_reg_requests - requests_before));
    end

    // Host reset alone, then an access in the first cycle after it ends
    check(host_reset_rises == 0, "no host reset reported at start-up or for a channel reset");
    fork
      send_cmd_packet(4, 6, sent);
      begin
        wait_host(3);
        #0.9;
        rst_host_n = 1'b0;
        wait_host(3);
        #0.4;
        rst_host_n = 1'b1;
      end
    join_any
    disable fork;
    cmd_axis_tvalid <= 1'b0;
    wait (u_dut.host_rst_n);
    apb_read(REG_DRIVE_KEY_HI, rdata, slverr);
    check(!slverr && rdata == 32'h0BAD_F00D, "channel read right after the host reset");
    check(host_reset_rises == 1, $sformatf("channel saw the host reset once (%0d)", host_reset_rises
          ));
    expect_read(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE cleared by the host reset");
    expect_read(REG_CNT_CMD, 32'h0, "CNT_CMD cleared by the host reset");
    ch_cmd_beats = {};
    send_cmd_packet(5, 2, sent);
    expect_cmd_packet(sent, "packet after the host reset");
  endtask

  // Write port reset order, watched through every test. The port must be in
  // reset from each fall of rst_ch_n until the channel core has been in
  // reset, and all through the core reset.
  bit          core_reset_since_raw = 1'b1;
  int unsigned port_order_faults = 0;
  int unsigned core_reset_entries = 0;

  // The first few faults are reported, and all are counted
  function automatic void port_order_fault(input string what);
    if (port_order_faults < 5) $error("%s", what);
    port_order_faults++;
  endfunction

  always @(negedge rst_ch_n) begin
    core_reset_since_raw = 1'b0;
    #0.02;
    if (ch_port_rst_n !== 1'b0)
      port_order_fault("write port reset did not follow rst_ch_n at once");
  end

  // Host edges, and their count when the core last entered reset
  int unsigned host_edges = 0;
  int unsigned core_reset_host_edge = 0;

  realtime     host_edge_time = 0.0;

  always @(posedge clk_host) begin
    host_edges++;
    host_edge_time = $realtime;
  end

  always @(negedge ch_core_rst_n) begin
    core_reset_since_raw = 1'b1;
    core_reset_entries++;
    core_reset_host_edge = host_edges;
  end

  always @(negedge clk_ch) begin
    if (ch_core_rst_n === 1'b0) core_reset_since_raw = 1'b1;
    if (ch_port_rst_n !== 1'b0 && (rst_ch_n !== 1'b1 || ch_core_rst_n !== 1'b1)) begin
      port_order_fault("write port out of reset during a channel reset");
    end
  end

  always @(posedge ch_port_rst_n) begin
    if (!core_reset_since_raw)
      port_order_fault("write port released before the channel core was reset");
  end

  // Reset test helpers
  task automatic pulse_channel_reset(input real width_ns);
    @(posedge clk_ch);
    #0.4;
    rst_ch_n = 1'b0;
    #(width_ns);
    rst_ch_n = 1'b1;
  endtask

  task automatic wait_core_reset(input int unsigned entries, input int unsigned limit,
                                 input string what);
    int unsigned waited = 0;
    while (core_reset_entries == entries && waited < limit) begin
      @(posedge clk_ch);
      waited++;
    end
    check(core_reset_entries > entries, $sformatf(
          "%s: channel core reset within %0d channel cycles", what, limit));
  endtask

  // The ports reopen, CH_DOWN was raised, and a register access and a
  // command packet reach the channel. A host reset can clear CH_DOWN or
  // come before the host side has seen the channel reset.
  task automatic expect_channel_back(input string what, input int unsigned packet,
                                     input bit expect_down = 1'b1);
    logic [APB_DATA_W-1:0] rdata;
    logic [APB_DATA_W-1:0] key;
    logic [AXIS_W:0] sent[$];
    bit slverr;
    int unsigned polls = 0;
    wait_host(6);
    do begin
      apb_read(REG_HOST_STATUS, rdata, slverr);
      polls++;
    end while (rdata[0] && polls < 100);
    check(!rdata[0], $sformatf("%s: ports reopen", what));
    apb_read(REG_IRQ_STATUS, rdata, slverr);
    if (expect_down) check(rdata[IRQ_CH_DOWN], $sformatf("%s: CH_DOWN raised", what));
    apb_write(REG_IRQ_STATUS, 32'hFF, 4'b0001, slverr);
    key = $urandom();
    apb_write(REG_DRIVE_KEY_LO, key, 4'b1111, slverr);
    check(!slverr, $sformatf("%s: channel register write", what));
    expect_read(REG_DRIVE_KEY_LO, key, $sformatf("%s: channel register read back", what));
    ch_cmd_beats = {};
    send_cmd_packet(packet, 3, sent);
    expect_cmd_packet(sent, $sformatf("%s: command packet", what));
  endtask

  task automatic stop_host_clock();
    host_clock_stopped = 1'b1;
    wait (!clk_host);
    repeat (20) @(posedge clk_ch);
  endtask

  // A 50-cycle channel reset while clk_host is stopped. The core waits for
  // the host side, the write port stays in reset, and the reset is taken
  // once clk_host runs again.
  task automatic run_host_stopped();
    int unsigned entries;
    int unsigned resumed_at;
    bit          port_held = 1'b1;

    expect_read(REG_HOST_STATUS, 32'h0, "channel up before the test");
    entries = core_reset_entries;
    stop_host_clock();
    @(posedge clk_ch);
    #0.6;
    rst_ch_n = 1'b0;
    repeat (50) @(posedge clk_ch);
    #0.3;
    rst_ch_n = 1'b1;
    repeat (500) begin
      @(negedge clk_ch);
      if (ch_port_rst_n !== 1'b0) port_held = 1'b0;
    end
    check(port_held, "write port held in reset while clk_host is stopped");
    check(core_reset_entries == entries && ch_core_rst_n === 1'b1,
          "channel core waits for the host side");
    resumed_at = host_edges;
    host_clock_stopped = 1'b0;
    wait_core_reset(entries, 64, "clk_host resumed");
    check(core_reset_host_edge - resumed_at <= 4, $sformatf(
          "core reset %0d host edges after clk_host resumed", core_reset_host_edge - resumed_at));
    $display("core reset %0d host edges after clk_host resumed", core_reset_host_edge - resumed_at);
    expect_channel_back("after a reset with clk_host stopped", 10);
  endtask

  // Port reset release order over the reset sequence's corner cases
  task automatic run_reset_order();
    int unsigned entries;
    int unsigned resumed_at;

    // A pulse shorter than a clk_ch cycle
    entries = core_reset_entries;
    pulse_channel_reset(0.3);
    wait_core_reset(entries, 64, "short pulse");
    expect_channel_back("after a short pulse", 20);

    // A second raw reset before the first has reset the core
    entries = core_reset_entries;
    pulse_channel_reset(0.3);
    wait_host(1);
    pulse_channel_reset(0.5);
    wait_core_reset(entries, 64, "two pulses");
    expect_channel_back("after two pulses", 21);

    // A raw reset while the core counts out its release hold, early and late
    for (int unsigned delay = 2; delay <= 6; delay += 4) begin
      entries = core_reset_entries;
      pulse_channel_reset(0.3);
      wait_core_reset(entries, 64, "pulse before the hold");
      @(negedge u_dut.u_reset.ch_reset_req_q);
      repeat (delay) @(posedge clk_ch);
      pulse_channel_reset(0.4);
      wait_host(40);
      expect_channel_back($sformatf("after a pulse %0d cycles into the hold", delay), 22 + delay);
    end

    // A host reset while a channel reset is pending
    entries = core_reset_entries;
    pulse_channel_reset(0.3);
    wait_host(1);
    #0.7;
    rst_host_n = 1'b0;
    wait_host(3);
    rst_host_n = 1'b1;
    wait_core_reset(entries, 64, "host reset during a channel reset");
    expect_channel_back("after a host reset during a channel reset", 30, 1'b0);

    // A short pulse with clk_host stopped, and clk_host back much later
    entries = core_reset_entries;
    stop_host_clock();
    pulse_channel_reset(0.05);
    repeat (3000) @(posedge clk_ch);
    check(core_reset_entries == entries, "channel core waits for the stopped host clock");
    resumed_at = host_edges;
    host_clock_stopped = 1'b0;
    wait_core_reset(entries, 64, "clk_host resumed after a short pulse");
    check(core_reset_host_edge - resumed_at <= 4, $sformatf(
          "core reset %0d host edges after clk_host resumed", core_reset_host_edge - resumed_at));
    expect_channel_back("after a short pulse with clk_host stopped", 31);

    // A host reset with clk_host stopped resets the core at once
    entries = core_reset_entries;
    stop_host_clock();
    pulse_channel_reset(0.3);
    repeat (100) @(posedge clk_ch);
    rst_host_n = 1'b0;
    #0.1;
    check(!ch_core_rst_n, "host reset with clk_host stopped resets the core at once");
    repeat (100) @(posedge clk_ch);
    rst_host_n = 1'b1;
    repeat (20) @(posedge clk_ch);
    host_clock_stopped = 1'b0;
    wait_host(10);
    check(core_reset_entries == entries + 1,
          "one core reset for a host reset with clk_host stopped");
    expect_channel_back("after a host reset with clk_host stopped", 32, 1'b0);
  endtask

  // Phase of clk_ch against clk_host, as the time from a clk_host edge to the
  // next clk_ch edge
  task automatic set_ch_phase(input real phase_ns);
    realtime host_time;
    real slip;
    @(posedge clk_host);
    host_time = $realtime;
    @(posedge clk_ch);
    slip = phase_ns - ($realtime - host_time);
    if (slip < 0.0) slip += 2.0 * CH_HALF_NS;
    ch_clock_slip_ns = slip;
    wait_host(3);
  endtask

  // Channel error events as the channel leaves reset. Each reset is followed
  // by one error event at the delay-th clk_ch edge after the core's release,
  // most of them while the ports are still closed, or by none at delay 0,
  // and CH_ERROR must be set exactly when an event was raised. A long reset
  // released by the testbench just after a clk_host edge, or a channel period
  // later, with clk_ch at one of eight phases against clk_host, puts the
  // core's release into each sixteenth of the clk_host period. The phase is
  // measured, and every sixteenth must be met at every delay. A short pulse
  // is tried at the eight phases too.
  localparam int unsigned ERROR_DELAYS = 30;
  localparam int unsigned ERROR_BINS = 16;
  localparam int unsigned CH_PHASES = 8;
  localparam real HOST_PERIOD_NS = 2.0 * HOST_HALF_NS;
  localparam real CH_PERIOD_NS = 2.0 * CH_HALF_NS;

  task automatic raise_error_event();
    seq_hif_error_event <= 1'b1;
    @(posedge clk_ch);
    seq_hif_error_event <= 1'b0;
  endtask

  task automatic run_error_release();
    logic [APB_DATA_W-1:0] rdata;
    bit slverr;
    bit [ERROR_BINS-1:0] bins_met;
    int unsigned trials = 0;
    int unsigned missed = 0;
    int unsigned spurious = 0;
    int unsigned reopen_edges = 0;

    for (int unsigned delay = 0; delay <= ERROR_DELAYS; delay++) begin
      bins_met = '0;
      for (int unsigned trial = 0; trial < 3 * CH_PHASES; trial++) begin
        int unsigned release_edge;
        realtime release_phase;
        int unsigned bin;
        string what;

        // Long resets released one channel period apart, then short pulses
        set_ch_phase((real'(trial % CH_PHASES) + 0.5) * CH_PERIOD_NS / CH_PHASES);

        apb_write(REG_IRQ_STATUS, 32'h1F, 4'b0001, slverr);
        expect_read(REG_IRQ_STATUS, 32'h0, $sformatf(
                    "error event %0d cycles after release: IRQ_STATUS before the reset", delay));

        if (trial < 2 * CH_PHASES) begin
          @(posedge clk_host);
          #0.4;
          rst_ch_n = 1'b0;
          wait (!ch_core_rst_n);
          repeat (4) @(posedge clk_ch);
          @(posedge clk_host);
          #(0.05 + CH_PERIOD_NS * (trial / CH_PHASES));
          rst_ch_n = 1'b1;
        end else begin
          pulse_channel_reset(0.3);
        end

        // The event is sampled at the delay-th clk_ch edge after the release
        @(posedge ch_core_rst_n);
        release_edge = host_edges;
        release_phase = $realtime - host_edge_time;
        bin = int'($floor(release_phase / HOST_PERIOD_NS * ERROR_BINS)) % ERROR_BINS;
        if (trial < 2 * CH_PHASES) bins_met[bin] = 1'b1;
        what = $sformatf("error event %0d cycles after a release %.3f ns after clk_host", delay,
                         release_phase);
        if (delay != 0) begin
          repeat (delay - 1) @(posedge clk_ch);
          raise_error_event();
        end

        wait (u_dut.host_open_q);
        if (host_edges - release_edge > reopen_edges) reopen_edges = host_edges - release_edge;
        wait_host(12);
        apb_read(REG_IRQ_STATUS, rdata, slverr);
        check(!slverr && rdata[IRQ_CH_DOWN], {what, ": CH_DOWN"});
        if (delay != 0 && !rdata[IRQ_CH_ERROR]) begin
          $error("%s: no CH_ERROR", what);
          missed++;
        end
        if (delay == 0 && rdata[IRQ_CH_ERROR]) begin
          $error("%s: CH_ERROR with no event", what);
          spurious++;
        end
        trials++;
      end
      check(&bins_met, $sformatf(
            "error event %0d cycles after release: release phase bins %b", delay, bins_met));
    end
    $display("ports reopen up to %0d host edges after the core release", reopen_edges);
    $display("%0d resets, delays 0 to %0d: %0d events without CH_ERROR, %0d spurious CH_ERROR",
             trials, ERROR_DELAYS, missed, spurious);
    errors += missed + spurious;
    expect_channel_back("after the error events", 40);
  endtask

  // Channel error events with clk_host stopped: one to three events in a row,
  // and a channel reset whose grant is the last clk_host edge before the
  // clock stops, or one of the three before it, with an event after the
  // release. The reset is tried with and without an event raised as rst_ch_n
  // falls, whose request can still be in flight when the core enters reset.
  task automatic run_error_stopped();
    logic [APB_DATA_W-1:0] rdata;
    bit slverr;

    for (int unsigned events = 1; events <= 3; events++) begin
      apb_write(REG_IRQ_STATUS, 32'h1F, 4'b0001, slverr);
      stop_host_clock();
      repeat (events) begin
        raise_error_event();
        repeat (10) @(posedge clk_ch);
      end
      host_clock_stopped = 1'b0;
      wait_host(20);
      apb_read(REG_IRQ_STATUS, rdata, slverr);
      check(rdata[IRQ_CH_ERROR], $sformatf(
            "%0d error events with clk_host stopped: CH_ERROR (IRQ_STATUS %h)", events, rdata));
    end

    for (int unsigned trial = 0; trial < 8; trial++) begin
      int unsigned edges;
      bit early_event;
      string what;
      edges = trial % 4;
      early_event = (trial >= 4);
      what = $sformatf(
          "clk_host stopped %0d edges after the core reset grant%s",
          edges,
          early_event ? ", event as rst_ch_n falls" : ""
      );
      apb_write(REG_IRQ_STATUS, 32'h1F, 4'b0001, slverr);
      @(posedge clk_host);
      #0.4;
      rst_ch_n = 1'b0;
      if (early_event) raise_error_event();
      @(posedge u_dut.u_reset.host_grant_q);
      repeat (edges) @(posedge clk_host);
      host_clock_stopped = 1'b1;
      repeat (6) @(posedge clk_ch);
      rst_ch_n = 1'b1;
      @(posedge ch_core_rst_n);
      repeat (2) @(posedge clk_ch);
      raise_error_event();
      repeat (100) @(posedge clk_ch);
      host_clock_stopped = 1'b0;
      wait (u_dut.host_open_q);
      wait_host(20);
      apb_read(REG_IRQ_STATUS, rdata, slverr);
      check(rdata[IRQ_CH_ERROR], $sformatf("%s: CH_ERROR (IRQ_STATUS %h)", what, rdata));
    end
    expect_channel_back("after the error events with clk_host stopped", 41);
  endtask

  // Test sequence
  initial begin
    string test_name;

    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";

    // Both resets fall after time zero and before the first clock edge, so
    // every asynchronous reset sees an edge when the flops start random
    #0.1;
    rst_host_n = 1'b0;
    rst_ch_n   = 1'b0;
    #12.9;
    rst_host_n = 1'b1;
    #7;
    rst_ch_n = 1'b1;
    wait_host(20);

    case (test_name)
      "smoke": run_smoke();
      "host_stopped": run_host_stopped();
      "reset_order": run_reset_order();
      "error_events": begin
        run_error_release();
        run_error_stopped();
      end
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase

    wait_host(20);
    check(port_order_faults == 0, $sformatf("write port reset order (%0d faults)", port_order_faults
          ));
    $display("%0d channel core resets in %.1f us", core_reset_entries, $realtime / 1000.0);
    if (errors == 0) $display("PASS tb_kr_hif %s", test_name);
    else $error("FAIL tb_kr_hif %s: %0d errors", test_name, errors);
    $finish;
  end

  initial begin
    #(WATCHDOG_NS);
    $error("watchdog expired");
    $finish;
  end

  // verilator lint_on PROCASSINIT
  // verilator lint_on BLKSEQ

endmodule
