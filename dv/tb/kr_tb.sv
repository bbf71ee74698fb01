// Top-level testbench for kr_rdc
module kr_tb;
  timeunit 1ps; timeprecision 1ps;

  import kr_pkg::*;

  parameter int unsigned LLR_W = 6;
  parameter int unsigned FIR_TAPS = 12;
  parameter int unsigned DET_CORES = 10;
  parameter int unsigned GLOBAL_CORES = 24;
  parameter int unsigned DEC_CPC = 2;

  localparam int CH_PERIOD = 2083;
  localparam int HOST_PERIOD = 4167;
  localparam int WCAP_TAIL = 10;

  // Tasks drive just after the clock edge, so no simulator can let the block
  // see the new value at the edge itself
  localparam int DRIVE_SKEW = 1;

  // Clocks and resets
  logic clk_ch;
  logic clk_host;
  // verilator lint_off SYNCASYNCNET
  // the testbench samples the resets it drives on purpose
  logic rst_ch_n;
  logic rst_host_n;
  // verilator lint_on SYNCASYNCNET

  // Channel side
  logic [LANES-1:0][ADC_W-1:0] adc_sample;
  logic [PI_W-1:0] pi_code;
  logic [LANES-1:0] write_nrz;
  logic [LANES-1:0][PRECOMP_W-1:0] write_precomp;
  logic read_gate;
  logic write_gate;
  logic servo_sector_pulse;

  // APB
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_STRB_W-1:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  // Streams
  logic [AXIS_W-1:0] cmd_axis_tdata;
  logic cmd_axis_tvalid;
  logic cmd_axis_tready;
  logic cmd_axis_tlast;
  logic [AXIS_W-1:0] cpl_axis_tdata;
  logic cpl_axis_tvalid;
  logic cpl_axis_tready;
  logic cpl_axis_tlast;
  logic cpl_axis_tuser;
  logic irq;

  kr_rdc #(
      .LLR_W       (LLR_W),
      .FIR_TAPS    (FIR_TAPS),
      .DET_CORES   (DET_CORES),
      .GLOBAL_CORES(GLOBAL_CORES),
      .DEC_CPC     (DEC_CPC)
  ) dut (
      .clk_ch         (clk_ch),
      .rst_ch_n       (rst_ch_n),
      .clk_host       (clk_host),
      .rst_host_n     (rst_host_n),
      .adc_sample     (adc_sample),
      .pi_code        (pi_code),
      .write_nrz      (write_nrz),
      .write_precomp  (write_precomp),
      .read_gate      (read_gate),
      .write_gate     (write_gate),
      .sector_pulse   (servo_sector_pulse),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_pprot      (apb_pprot),
      .apb_prdata     (apb_prdata),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
      .cmd_axis_tdata (cmd_axis_tdata),
      .cmd_axis_tvalid(cmd_axis_tvalid),
      .cmd_axis_tready(cmd_axis_tready),
      .cmd_axis_tlast (cmd_axis_tlast),
      .cpl_axis_tdata (cpl_axis_tdata),
      .cpl_axis_tvalid(cpl_axis_tvalid),
      .cpl_axis_tready(cpl_axis_tready),
      .cpl_axis_tlast (cpl_axis_tlast),
      .cpl_axis_tuser (cpl_axis_tuser),
      .irq            (irq)
  );

  // Head, media and ADC
  kr_plant plant (
      .clk_ch    (clk_ch),
      .read_gate (read_gate),
      .pi_code   (pi_code),
      .adc_sample(adc_sample)
  );

  int tb_errors;

  function automatic void tb_error(input string message);
    tb_errors++;
    $error("%s", message);
  endfunction

  // Run options
  string test_name;
  string case_dir;
  string vcd_file;
  bit capture_on;
  longint unsigned max_cycles = 64'd4_000_000;
  int cmd_gap_pct = 20;
  int cpl_ready_pct = 80;
  int unsigned seed = 1;

  // Free-running counters and reset history
  longint unsigned ch_cycle;
  longint unsigned host_cycle;
  int ch_reset_falls;
  int ch_reset_rises;
  longint unsigned ch_reset_fall_cycle[$];
  longint unsigned ch_reset_rise_cycle[$];

  //--------------------------------------------------------------------------
  // Clocks
  //--------------------------------------------------------------------------

  // Random phases and offsets can be zero
  // verilator lint_off ZERODLY

  // The two clocks start with a seed-dependent offset so that every seed
  // exercises a different alignment of the crossings.
  int ch_phase;
  int host_phase;

  // While set, clk_host stays low and its edges are skipped, so that it
  // resumes on its own grid without a short pulse
  bit host_clock_stop;

  task automatic run_clocks();
    fork
      begin
        #(ch_phase);
        forever begin
          clk_ch = 1'b1;
          #(CH_PERIOD / 2 + 1);
          clk_ch = 1'b0;
          #(CH_PERIOD / 2);
        end
      end
      begin
        #(host_phase);
        forever begin
          if (!host_clock_stop) clk_host = 1'b1;
          #(HOST_PERIOD / 2 + 1);
          clk_host = 1'b0;
          #(HOST_PERIOD / 2);
        end
      end
    join_none
  endtask

  always @(posedge clk_ch) ch_cycle <= ch_cycle + 1;
  always @(posedge clk_host) host_cycle <= host_cycle + 1;

  // Watchdog
  always @(posedge clk_ch) begin
    if (ch_cycle >= max_cycles) begin
      tb_error($sformatf(
               "watchdog: %0d clk_ch cycles without an end of test %s", ch_cycle, test_name));
      $finish;
    end
  end

  task automatic wait_ch(input int n);
    repeat (n) @(posedge clk_ch);
  endtask

  task automatic wait_host(input int n);
    repeat (n) @(posedge clk_host);
  endtask

  //--------------------------------------------------------------------------
  // Resets
  //--------------------------------------------------------------------------

  task automatic reset_channel(input int host_cycles);
    #($urandom_range(HOST_PERIOD - 1, 0));
    rst_ch_n = 1'b0;
    ch_reset_falls++;
    ch_reset_fall_cycle.push_back(ch_cycle);
    repeat (host_cycles) @(posedge clk_host);
    #($urandom_range(HOST_PERIOD - 1, 0));
    rst_ch_n = 1'b1;
    ch_reset_rises++;
    ch_reset_rise_cycle.push_back(ch_cycle);
  endtask

  task automatic reset_host(input int host_cycles);
    #($urandom_range(HOST_PERIOD - 1, 0));
    rst_host_n = 1'b0;
    repeat (host_cycles) @(posedge clk_host);
    #($urandom_range(HOST_PERIOD - 1, 0));
    rst_host_n = 1'b1;
  endtask

  // verilator lint_on ZERODLY

  // The PI code returns to 0 in one step as the channel logic enters reset,
  // at power-up and at every channel reset. The plant lets that step pass
  // from the fall of rst_ch_n to PI_RESET_WINDOW edges after its rise, which
  // covers the host side's four cycles to close its ports for any reset
  // length, and checks the slew limit everywhere else.
  localparam int PI_RESET_WINDOW = 16;
  int pi_reset_window;

  always @(posedge clk_ch or negedge rst_ch_n) begin
    if (rst_ch_n === 1'b0) begin
      pi_reset_window <= PI_RESET_WINDOW;
      plant.pi_model.reset_step_allowed <= 1'b1;
    end else if (pi_reset_window > 0) begin
      pi_reset_window <= pi_reset_window - 1;
    end else begin
      plant.pi_model.reset_step_allowed <= 1'b0;
    end
  end

  //--------------------------------------------------------------------------
  // APB master
  //--------------------------------------------------------------------------

  semaphore apb_lock = new(1);
  int apb_gap_max = 3;
  int apb_timeout = 2000;
  int apb_wait_states;

  // Setup is driven at the time of the call, so a caller that wakes up just
  // after a reset release gets its setup phase sampled by the first edge.
  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    int   waited;
    logic ready;
    apb_lock.get(1);
    repeat ($urandom_range(apb_gap_max, 0)) @(posedge clk_host);
    #(DRIVE_SKEW);
    apb_psel <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite <= write;
    apb_paddr <= addr;
    apb_pwdata <= write ? wdata : $urandom();
    apb_pstrb <= write ? strb : 4'h0;
    apb_pprot <= 3'($urandom());
    @(posedge clk_host);
    #(DRIVE_SKEW);
    apb_penable <= 1'b1;
    waited = 0;
    // The response is sampled mid-cycle, where it is stable in any simulator,
    // and the transfer completes on the following edge.
    do begin
      @(negedge clk_host);
      ready  = apb_pready;
      rdata  = apb_prdata;
      slverr = apb_pslverr;
      @(posedge clk_host);
      waited++;
      if (waited > apb_timeout) begin
        tb_error(
            $sformatf(
            "APB %s 0x%03h: no PREADY after %0d cycles", write ? "write" : "read", addr, apb_timeout
            ));
        $finish;
      end
    end while (ready !== 1'b1);
    apb_wait_states = waited - 1;
    #(DRIVE_SKEW);
    apb_psel <= 1'b0;
    apb_penable <= 1'b0;
    apb_pwrite <= 1'b0;
    apb_pstrb <= 4'h0;
    apb_lock.put(1);
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic slverr);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, strb, unused, slverr);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output logic slverr);
    apb_access(1'b0, addr, 32'h0, 4'h0, data, slverr);
  endtask

  // Testbench processes below use blocking temporaries inside clocked blocks
  // verilator lint_off BLKSEQ

  //--------------------------------------------------------------------------
  // Command stream master
  //--------------------------------------------------------------------------

  typedef struct {
    logic [AXIS_W-1:0] data;
    bit last;
    int packet;
  } cmd_beat_t;

  // One record per beat taken by the block, with the reset history at that edge
  typedef struct {
    int packet;
    bit last;
    int ch_falls;
    int ch_rises;
    longint unsigned at_ch_cycle;
  } cmd_taken_t;

  cmd_beat_t cmd_queue[$];
  cmd_taken_t cmd_taken[$];
  int cmd_packets_pushed;
  int cmd_packets_taken;
  longint unsigned cmd_beats_taken;
  bit cmd_pause;

  always @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      cmd_axis_tvalid <= 1'b0;
      cmd_axis_tlast  <= 1'b0;
    end else begin
      bit taken;
      taken = (cmd_axis_tvalid === 1'b1) && (cmd_axis_tready === 1'b1);
      if (taken) begin
        cmd_beat_t  beat;
        cmd_taken_t rec;
        beat = cmd_queue.pop_front();
        rec.packet = beat.packet;
        rec.last = beat.last;
        rec.ch_falls = ch_reset_falls;
        rec.ch_rises = ch_reset_rises;
        rec.at_ch_cycle = ch_cycle;
        cmd_taken.push_back(rec);
        cmd_beats_taken++;
        if (beat.last) cmd_packets_taken++;
      end
      if (cmd_axis_tvalid === 1'b1 && !taken) begin
        // hold the offer
      end else if (cmd_queue.size() != 0 && !cmd_pause && $urandom_range(
              99, 0
          ) >= cmd_gap_pct) begin
        cmd_axis_tvalid <= 1'b1;
        cmd_axis_tdata  <= cmd_queue[0].data;
        cmd_axis_tlast  <= cmd_queue[0].last;
      end else begin
        cmd_axis_tvalid <= 1'b0;
        cmd_axis_tdata  <= {4{$urandom()}};
        cmd_axis_tlast  <= 1'($urandom());
      end
    end
  end

  function automatic void cmd_push(input logic [127:0] data, input bit last);
    cmd_beat_t beat;
    beat.data   = data;
    beat.last   = last;
    beat.packet = cmd_packets_pushed;
    cmd_queue.push_back(beat);
    if (last) cmd_packets_pushed++;
  endfunction

  function automatic logic [127:0] desc_beat(input logic [3:0] opcode, input logic capture,
                                             input logic [2:0] zone, input logic [15:0] cmd_id,
                                             input logic [47:0] lba);
    cmd_desc_t desc;
    desc = '0;
    desc.opcode = opcode_e'(opcode);
    desc.capture = capture;
    desc.zone = zone;
    desc.cmd_id = cmd_id;
    desc.lba = lba;
    return desc;
  endfunction

  // A READ or REDECODE descriptor closes its packet, a WRITE descriptor opens one
  function automatic void cmd_push_desc(input logic [3:0] opcode, input logic capture,
                                        input logic [2:0] zone, input logic [15:0] cmd_id,
                                        input logic [47:0] lba);
    cmd_push(desc_beat(opcode, capture, zone, cmd_id, lba), opcode != OP_WRITE);
  endfunction

  task automatic cmd_idle();
    while (cmd_queue.size() != 0 || cmd_axis_tvalid === 1'b1) @(posedge clk_host);
  endtask

  //--------------------------------------------------------------------------
  // Completion stream sink
  //--------------------------------------------------------------------------

  typedef struct {
    logic [AXIS_W-1:0] beats[$];
    bit tuser_last;
    longint unsigned at_ch_cycle;
  } cpl_pkt_t;

  cpl_pkt_t cpl_packets[$];
  cpl_pkt_t cpl_partial;
  bit cpl_hold_on;
  int cpl_packets_taken;

  always @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      cpl_axis_tready <= 1'b0;
      cpl_partial.beats.delete();
    end else begin
      if (cpl_axis_tvalid === 1'b1 && cpl_axis_tready === 1'b1) begin
        cpl_partial.beats.push_back(cpl_axis_tdata);
        if (cpl_axis_tlast === 1'b1) begin
          cpl_partial.tuser_last  = (cpl_axis_tuser === 1'b1);
          cpl_partial.at_ch_cycle = ch_cycle;
          cpl_packets.push_back(cpl_partial);
          cpl_partial.beats.delete();
          cpl_packets_taken++;
        end else if (cpl_axis_tuser !== 1'b0) begin
          tb_error($sformatf("completion beat without tlast has tuser=%b", cpl_axis_tuser));
        end
      end
      cpl_axis_tready <= !cpl_hold_on && ($urandom_range(99, 0) < cpl_ready_pct);
    end
  end

  function automatic void cpl_hold(input bit hold);
    cpl_hold_on = hold;
  endfunction

  // Timeout in clk_ch cycles
  task automatic cpl_get(output cpl_pkt_t p, input int timeout_cycles);
    longint unsigned limit;
    limit = ch_cycle + longint'(timeout_cycles);
    while (cpl_packets.size() == 0) begin
      if (ch_cycle >= limit) begin
        tb_error($sformatf("no completion packet within %0d clk_ch cycles", timeout_cycles));
        $finish;
      end
      @(posedge clk_ch);
    end
    p = cpl_packets.pop_front();
  endtask

  //--------------------------------------------------------------------------
  // Servo
  //--------------------------------------------------------------------------

  task automatic sector_pulse();
    @(posedge clk_ch);
    #(DRIVE_SKEW);
    servo_sector_pulse <= 1'b1;
    @(posedge clk_ch);
    #(DRIVE_SKEW);
    servo_sector_pulse <= 1'b0;
  endtask

  task automatic sector_pulse_once();
    sector_pulse();
  endtask

  // Gate high for exactly the given number of sampling edges
  task automatic write_gate_for(input int cycles);
    @(posedge clk_ch);
    #(DRIVE_SKEW);
    write_gate <= 1'b1;
    repeat (cycles) @(posedge clk_ch);
    #(DRIVE_SKEW);
    write_gate <= 1'b0;
  endtask

  task automatic read_gate_for(input int cycles);
    @(posedge clk_ch);
    #(DRIVE_SKEW);
    read_gate <= 1'b1;
    repeat (cycles) @(posedge clk_ch);
    #(DRIVE_SKEW);
    read_gate <= 1'b0;
  endtask

  //--------------------------------------------------------------------------
  // Write capture
  //--------------------------------------------------------------------------

  // Line n of a capture is the output during the cycle that starts n edges
  // after the first edge that samples the gate high, so the first NRZ bit of
  // a sector is expected on line WRITE_LATENCY.
  int wcap_index;
  int wcap_fd;
  int wcap_tail;
  // Two-state, so that a capture never opens on a random start value
  bit wcap_gate_q;
  longint unsigned wgate_rise_cycle;
  int wgate_count;

  always @(posedge clk_ch) begin
    if (write_gate === 1'b1 && wcap_gate_q !== 1'b1) begin
      wgate_rise_cycle <= ch_cycle;
      wgate_count <= wgate_count + 1;
    end
    wcap_gate_q <= write_gate;
  end

  always @(negedge clk_ch) begin
    if (capture_on) begin
      if (wcap_gate_q === 1'b1) begin
        if (wcap_fd == 0) begin
          wcap_fd = $fopen($sformatf("%s/wcap_%0d.hex", case_dir, wcap_index), "w");
          if (wcap_fd == 0) $fatal(1, "cannot open %s/wcap_%0d.hex", case_dir, wcap_index);
          wcap_index++;
        end
        wcap_tail = WCAP_TAIL;
        $fwrite(wcap_fd, "%02h %06h\n", write_nrz, write_precomp);
      end else if (wcap_fd != 0) begin
        $fwrite(wcap_fd, "%02h %06h\n", write_nrz, write_precomp);
        wcap_tail--;
        if (wcap_tail == 0) begin
          $fclose(wcap_fd);
          wcap_fd = 0;
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // Read sample capture
  //--------------------------------------------------------------------------

  // File rcap_n.hex holds the ADC words of read gate n, one per edge that
  // samples the gate high, packed as on adc_sample. Both signals change only
  // after the edge, so the words are the ones that the front end takes.
  int rcap_index;
  int rcap_fd;

  always @(posedge clk_ch) begin
    if (capture_on) begin
      if (read_gate === 1'b1) begin
        if (rcap_fd == 0) begin
          rcap_fd = $fopen($sformatf("%s/rcap_%0d.hex", case_dir, rcap_index), "w");
          if (rcap_fd == 0) $fatal(1, "cannot open %s/rcap_%0d.hex", case_dir, rcap_index);
          rcap_index++;
        end
        $fwrite(rcap_fd, "%014h\n", adc_sample);
      end else if (rcap_fd != 0) begin
        $fclose(rcap_fd);
        rcap_fd = 0;
      end
    end
  end

  // verilator lint_on BLKSEQ

  //--------------------------------------------------------------------------
  // Port monitors
  //--------------------------------------------------------------------------

  int host_edges_since_ch_fall;
  logic [AXIS_W-1:0] cpl_data_q;
  logic cpl_last_q;
  logic cpl_user_q;
  logic cpl_stall_q;

  // A stalled completion beat must stay offered and unchanged
  always @(posedge clk_host) begin
    if (rst_host_n === 1'b1) begin
      if (cpl_stall_q) begin
        if (cpl_axis_tvalid !== 1'b1)
          tb_error($sformatf("cpl_axis_tvalid dropped while a beat was offered and not taken"));
        else if (cpl_axis_tdata !== cpl_data_q || cpl_axis_tlast !== cpl_last_q ||
                 cpl_axis_tuser !== cpl_user_q)
          tb_error($sformatf(
                   "completion beat changed while stalled: %h/%b/%b became %h/%b/%b",
                   cpl_data_q,
                   cpl_last_q,
                   cpl_user_q,
                   cpl_axis_tdata,
                   cpl_axis_tlast,
                   cpl_axis_tuser
                   ));
      end
      if ($isunknown(cpl_axis_tvalid) || $isunknown(cmd_axis_tready))
        tb_error($sformatf(
                 "stream handshake unknown: cpl_axis_tvalid=%b cmd_axis_tready=%b",
                 cpl_axis_tvalid,
                 cmd_axis_tready
                 ));
      if (cpl_axis_tvalid === 1'b1 && ($isunknown(
              cpl_axis_tdata
          ) || $isunknown(
              cpl_axis_tlast
          ) || $isunknown(
              cpl_axis_tuser
          )))
        tb_error($sformatf("completion beat offered with unknown bits: %h", cpl_axis_tdata));
      if ($isunknown(
              apb_pready
          ) || (apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1 && $isunknown(
              apb_pslverr
          )))
        tb_error($sformatf("APB response unknown: pready=%b pslverr=%b", apb_pready, apb_pslverr));
      if ($isunknown(irq)) tb_error($sformatf("irq unknown"));
    end
    cpl_stall_q <= (rst_host_n === 1'b1) && (cpl_axis_tvalid === 1'b1) &&
        (cpl_axis_tready !== 1'b1);
    cpl_data_q <= cpl_axis_tdata;
    cpl_last_q <= cpl_axis_tlast;
    cpl_user_q <= cpl_axis_tuser;
  end

  // Ports close within four host cycles of a channel reset and stay closed
  always @(posedge clk_host) begin
    if (rst_ch_n === 1'b0) begin
      host_edges_since_ch_fall <= host_edges_since_ch_fall + 1;
      if (host_edges_since_ch_fall >= 4 && rst_host_n === 1'b1) begin
        if (cmd_axis_tready !== 1'b0)
          tb_error($sformatf(
                   "cmd_axis_tready=%b %0d host cycles into a channel reset",
                   cmd_axis_tready,
                   host_edges_since_ch_fall
                   ));
        // The closing beat of a cut packet may still be offered
        if (cpl_axis_tvalid === 1'b1 && !cpl_stall_q &&
            !(cpl_axis_tlast === 1'b1 && cpl_axis_tuser === 1'b1 && cpl_axis_tdata === '0))
          tb_error($sformatf(
                   "new completion beat offered %0d host cycles into a channel reset",
                   host_edges_since_ch_fall
                   ));
      end
    end else begin
      host_edges_since_ch_fall <= 0;
    end
  end

  // Both stream ports stay closed while the host domain is in reset. A reset
  // that falls in the same time step as a clk_host edge is judged from the
  // next edge, because the order of the two within that step is free.
  bit host_reset_seen_q;

  always @(posedge clk_host) begin
    host_reset_seen_q <= (rst_host_n === 1'b0);
    if (rst_host_n === 1'b0 && host_reset_seen_q && host_cycle != 0) begin
      if (cmd_axis_tready !== 1'b0)
        tb_error($sformatf("cmd_axis_tready=%b during a host reset", cmd_axis_tready));
      if (cpl_axis_tvalid !== 1'b0)
        tb_error($sformatf("cpl_axis_tvalid=%b during a host reset", cpl_axis_tvalid));
    end
  end

  // The write driver outputs clear with the raw channel reset
  always @(negedge rst_ch_n) begin
    #1;
    if (ch_reset_falls > 0 && rst_ch_n === 1'b0 && (write_nrz !== '0 || write_precomp !== '0))
      tb_error($sformatf(
               "write outputs not cleared by rst_ch_n: nrz=%h precomp=%h", write_nrz, write_precomp
               ));
  end

  //--------------------------------------------------------------------------
  // Tests
  //--------------------------------------------------------------------------

  `include "kr_host_tests.svh"
  `include "kr_write_tests.svh"
  `include "kr_read_tests.svh"
  `include "kr_system_tests.svh"
  `include "kr_adapt_tests.svh"
  `include "kr_mixed_tests.svh"
  `include "kr_error_tests.svh"

  task automatic pass();
    $display("kr_tb: %0d clk_ch cycles, %0.1f us", ch_cycle, $realtime / 1.0e6);
    if (tb_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", tb_errors);
    $finish;
  endtask

  initial begin
    ch_phase = -1;
    host_phase = -1;
    rst_ch_n = 1'b0;
    rst_host_n = 1'b0;
    read_gate = 1'b0;
    write_gate = 1'b0;
    servo_sector_pulse = 1'b0;
    clk_ch = 1'b0;
    clk_host = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    cmd_axis_tvalid = 1'b0;
    cmd_axis_tdata = '0;
    cmd_axis_tlast = 1'b0;
    cpl_axis_tready = 1'b0;
    ch_cycle = 0;
    host_cycle = 0;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if ($value$plusargs("vcd=%s", vcd_file)) begin
      $dumpfile(vcd_file);
      $dumpvars(1, kr_tb);
    end
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=NAME given");
    capture_on = $value$plusargs("case_dir=%s", case_dir);
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("cmd_gap_pct=%d", cmd_gap_pct));
    void'($value$plusargs("cpl_ready_pct=%d", cpl_ready_pct));

    ch_phase   = $urandom_range(CH_PERIOD - 1, 0);
    host_phase = $urandom_range(HOST_PERIOD - 1, 0);
    void'($value$plusargs("ch_phase=%d", ch_phase));
    void'($value$plusargs("host_phase=%d", host_phase));
    $display("kr_tb: test %s, LLR_W %0d FIR_TAPS %0d DET_CORES %0d GLOBAL_CORES %0d DEC_CPC %0d",
             test_name, LLR_W, FIR_TAPS, DET_CORES, GLOBAL_CORES, DEC_CPC);
    $display("kr_tb: clk_ch phase %0d ps, clk_host phase %0d ps", ch_phase, host_phase);

    // Both resets fall after time 0, so that every asynchronous reset sees an
    // edge also when the block starts from random two-state values
    rst_ch_n   = 1'b1;
    rst_host_n = 1'b1;
    #(DRIVE_SKEW);
    rst_ch_n   = 1'b0;
    rst_host_n = 1'b0;
    run_clocks();

    // Both domains leave reset at random phases
    // verilator lint_off ZERODLY
    fork
      begin
        repeat (8) @(posedge clk_host);
        #($urandom_range(HOST_PERIOD - 1, 0));
        rst_host_n = 1'b1;
      end
      begin
        repeat (8) @(posedge clk_host);
        #($urandom_range(HOST_PERIOD - 1, 0));
        rst_ch_n = 1'b1;
      end
    join
    // verilator lint_on ZERODLY

    // Channel registers answer only once the host side has opened its ports
    begin
      logic [31:0] status;
      logic slverr;
      int tries;
      tries = 0;
      do begin
        apb_read(REG_HOST_STATUS, status, slverr);
        tries++;
        if (tries > 200) $fatal(1, "HOST_STATUS.channel_down still set after reset");
      end while (status !== 32'h0 || slverr !== 1'b0);
    end

    if (host_test_exists(test_name)) run_host_test(test_name);
    else if (write_test_exists(test_name)) run_write_test(test_name);
    else if (read_test_exists(test_name)) run_read_test(test_name);
    else if (system_test_exists(test_name)) run_system_test(test_name);
    else if (adapt_test_exists(test_name)) run_adapt_test(test_name);
    else if (mixed_test_exists(test_name)) run_mixed_test(test_name);
    else if (error_test_exists(test_name)) run_error_test(test_name);
    // Reads compared with the read model by the check step after the run
    else if (test_name == "read_model_compare" || test_name == "read_model_sweep")
      run_read_test(test_name);
    else $fatal(1, "unknown test %s", test_name);
  end

endmodule
