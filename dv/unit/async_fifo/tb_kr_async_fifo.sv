// Unit testbench for kr_async_fifo: two unrelated clocks, random traffic,
// resets of each side in mid-traffic, and an in-order scoreboard
module tb_kr_async_fifo;

  // Testbench processes update shared counters with blocking assignments
  // verilator lint_off BLKSEQ
  // verilator lint_off PROCASSINIT
  // verilator lint_off MULTIDRIVENPROC
  // The scoreboard samples the resets, and delays drawn from the seed are never zero
  // verilator lint_off SYNCASYNCNET
  // verilator lint_off ZERODLY

  localparam int unsigned WIDTH = 32;
  parameter int unsigned DEPTH = 8;
  localparam int unsigned RESET_EVENTS = 12;
  localparam int unsigned PHASE_CYCLES = 400;
  localparam int unsigned WATCHDOG_NS = 400_000;

  // Clocks with periods and phases drawn from the seed
  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  real  wr_half_ns;
  real  rd_half_ns;

  initial begin
    wr_half_ns = 1.0 + real'($urandom_range(0, 3000)) / 1000.0;
    rd_half_ns = 1.0 + real'($urandom_range(0, 3000)) / 1000.0;
    $display("wr period %0.3f ns, rd period %0.3f ns", 2.0 * wr_half_ns, 2.0 * rd_half_ns);
    #(real'($urandom_range(1, 1000)) / 1000.0);
    forever #(wr_half_ns) wr_clk = ~wr_clk;
  end

  initial begin
    #(real'($urandom_range(0, 1000)) / 1000.0 + 0.3);
    forever #(rd_half_ns) rd_clk = ~rd_clk;
  end

  // Raw resets, released through reset synchronizers as in a real block
  logic wr_rst_raw_n = 1'b1;
  logic rd_rst_raw_n = 1'b1;
  logic wr_rst_n;
  logic rd_rst_n;

  kr_reset_sync u_wr_reset_sync (
      .clk       (wr_clk),
      .rst_n     (wr_rst_raw_n),
      .sync_rst_n(wr_rst_n)
  );

  kr_reset_sync u_rd_reset_sync (
      .clk       (rd_clk),
      .rst_n     (rd_rst_raw_n),
      .sync_rst_n(rd_rst_n)
  );

  // Device under test
  logic             wr_en;
  logic [WIDTH-1:0] wr_data;
  logic             wr_full;
  logic             wr_almost_full;
  logic             wr_empty;
  logic             wr_live;
  logic             wr_peer_up;
  logic             rd_en;
  logic [WIDTH-1:0] rd_data;
  logic             rd_empty;
  logic             rd_live;
  logic             rd_peer_up;

  kr_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .wr_clk        (wr_clk),
      .wr_rst_n      (wr_rst_n),
      .wr_en         (wr_en),
      .wr_data       (wr_data),
      .wr_full       (wr_full),
      .wr_almost_full(wr_almost_full),
      .wr_empty      (wr_empty),
      .wr_live       (wr_live),
      .wr_peer_up    (wr_peer_up),
      .rd_clk        (rd_clk),
      .rd_rst_n      (rd_rst_n),
      .rd_en         (rd_en),
      .rd_data       (rd_data),
      .rd_empty      (rd_empty),
      .rd_live       (rd_live),
      .rd_peer_up    (rd_peer_up)
  );

  // Traffic rates in percent, changed per phase
  int unsigned             wr_rate = 50;
  int unsigned             rd_rate = 50;
  bit                      traffic_on = 1'b1;
  logic        [WIDTH-1:0] next_value = '0;

  always @(negedge wr_clk) begin
    wr_en   <= traffic_on && !wr_full && ($urandom_range(0, 99) < wr_rate);
    wr_data <= next_value;
  end

  always @(negedge rd_clk) begin
    rd_en <= !rd_empty && ($urandom_range(0, 99) < rd_rate);
  end

  // Scoreboard. Entries in the FIFO when a side resets, or when the write
  // side clears its pointer, are marked and may vanish. A marked entry must
  // never come out once the read side is live again.
  typedef struct {
    logic [WIDTH-1:0] value;
    bit               may_be_lost;
  } entry_t;

  entry_t      expected         [$];
  int unsigned pushes = 0;
  int unsigned pops = 0;
  int unsigned lost = 0;
  int unsigned full_cycles = 0;
  int unsigned empty_cycles = 0;
  int unsigned errors = 0;
  bit          rd_live_q = 1'b0;

  function automatic void mark_all();
    foreach (expected[i]) expected[i].may_be_lost = 1'b1;
  endfunction

  always @(posedge wr_clk) begin
    if (!wr_rst_n || u_dut.wr_flush) mark_all();
    if (wr_en && !wr_full) begin
      expected.push_back('{value: wr_data, may_be_lost: 1'b0});
      next_value <= next_value + 1'b1;
      pushes++;
    end
    if (wr_live && wr_full) full_cycles++;
    if (wr_en && !wr_live) begin
      $error("testbench wrote while the write side was down");
      errors++;
    end
  end

  always @(posedge rd_clk) begin
    if (!rd_rst_n) mark_all();
    if (rd_live && !rd_live_q) begin
      while (expected.size() > 0 && expected[0].may_be_lost) begin
        void'(expected.pop_front());
        lost++;
      end
    end
    rd_live_q <= rd_live;
    if (rd_live && rd_empty) empty_cycles++;
    if (rd_en && !rd_empty) begin
      pops++;
      while (expected.size() > 0 && expected[0].value != rd_data && expected[0].may_be_lost) begin
        void'(expected.pop_front());
        lost++;
      end
      if (expected.size() == 0) begin
        $error("read %h with nothing expected", rd_data);
        errors++;
      end else if (expected[0].value != rd_data) begin
        $error("read %h, expected %h", rd_data, expected[0].value);
        errors++;
        void'(expected.pop_front());
      end else begin
        void'(expected.pop_front());
      end
    end
  end

  // Flag consistency on each side
  always @(posedge wr_clk) begin
    if (wr_full && !wr_almost_full) begin
      $error("full without almost full");
      errors++;
    end
    if (wr_live && wr_full && wr_empty) begin
      $error("full and empty at once");
      errors++;
    end
    if (wr_live && !wr_peer_up) begin
      $error("write side live while its peer is down");
      errors++;
    end
  end

  always @(posedge rd_clk) begin
    if (rd_live && !rd_peer_up) begin
      $error("read side live while its peer is down");
      errors++;
    end
  end

  // A side held in reset is seen by the other side within the synchronizer delay
  int unsigned wr_down_rd_cycles = 0;
  int unsigned rd_down_wr_cycles = 0;

  always @(posedge rd_clk) begin
    wr_down_rd_cycles <= wr_rst_n ? 0 : wr_down_rd_cycles + 1;
    if (wr_down_rd_cycles >= 4 && !rd_empty) begin
      $error("read side not empty while the write side is in reset");
      errors++;
    end
  end

  always @(posedge wr_clk) begin
    rd_down_wr_cycles <= rd_rst_n ? 0 : rd_down_wr_cycles + 1;
    if (rd_down_wr_cycles >= 4 && !wr_full) begin
      $error("write side not full while the read side is in reset");
      errors++;
    end
  end

  // Phases of traffic with resets of each side at random moments
  int unsigned wr_resets = 0;
  int unsigned rd_resets = 0;

  task automatic pick_rates();
    case ($urandom_range(
        0, 3
    ))
      0: begin
        wr_rate = 90;
        rd_rate = 20;
      end
      1: begin
        wr_rate = 20;
        rd_rate = 90;
      end
      2: begin
        wr_rate = 100;
        rd_rate = 100;
      end
      default: begin
        wr_rate = $urandom_range(10, 100);
        rd_rate = $urandom_range(10, 100);
      end
    endcase
  endtask

  task automatic pulse_reset(input int unsigned side);
    real hold_ns;
    hold_ns = real'($urandom_range(1, 40)) + real'($urandom_range(0, 999)) / 1000.0;
    if (side == 0 || side == 2) begin
      wr_rst_raw_n = 1'b0;
      wr_resets++;
    end
    if (side == 1 || side == 2) begin
      rd_rst_raw_n = 1'b0;
      rd_resets++;
    end
    #(hold_ns);
    wr_rst_raw_n = 1'b1;
    rd_rst_raw_n = 1'b1;
  endtask

  initial begin
    wr_en   = 1'b0;
    rd_en   = 1'b0;
    wr_data = '0;

    // Both resets fall after time zero and before the first clock edge, so
    // every asynchronous reset sees an edge when the flops start random
    #0.1;
    wr_rst_raw_n = 1'b0;
    rd_rst_raw_n = 1'b0;
    #19.9;
    wr_rst_raw_n = 1'b1;
    #(real'($urandom_range(1, 20)));
    rd_rst_raw_n = 1'b1;

    for (int unsigned event_index = 0; event_index < RESET_EVENTS; event_index++) begin
      pick_rates();
      repeat (PHASE_CYCLES) @(posedge wr_clk);
      #(real'($urandom_range(1, 999)) / 1000.0);
      pulse_reset(event_index % 3);
    end

    // Drain
    pick_rates();
    repeat (PHASE_CYCLES) @(posedge wr_clk);
    traffic_on = 1'b0;
    rd_rate    = 100;
    repeat (4 * DEPTH + 20) @(posedge rd_clk);
    repeat (10) @(posedge wr_clk);

    foreach (expected[i]) begin
      if (!expected[i].may_be_lost) begin
        $error("entry %h was written but never read", expected[i].value);
        errors++;
      end
    end
    if (pops < 1000 || full_cycles == 0 || empty_cycles == 0 || wr_resets < 4 || rd_resets < 4) begin
      $error("weak run: pops %0d, full cycles %0d, empty cycles %0d, resets %0d/%0d", pops,
             full_cycles, empty_cycles, wr_resets, rd_resets);
      errors++;
    end
    $display("pushes %0d pops %0d lost in resets %0d full cycles %0d empty cycles %0d", pushes,
             pops, lost, full_cycles, empty_cycles);
    $display("write resets %0d read resets %0d", wr_resets, rd_resets);
    if (errors == 0) $display("PASS tb_kr_async_fifo");
    else $error("FAIL tb_kr_async_fifo: %0d errors", errors);
    $finish;
  end

  initial begin
    #(WATCHDOG_NS);
    $error("watchdog expired");
    $finish;
  end

  // verilator lint_on ZERODLY
  // verilator lint_on SYNCASYNCNET
  // verilator lint_on MULTIDRIVENPROC
  // verilator lint_on PROCASSINIT
  // verilator lint_on BLKSEQ

endmodule
