// Bring-up testbench for the write formatter
module kr_wrf_tb;
  import kr_pkg::*;

  localparam int unsigned SECTORS = 24;
  localparam int unsigned WATCHDOG = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic port_rst_n = 1'b0;
  logic hdr_valid = 1'b0;
  logic hdr_ready;
  wrf_hdr_t hdr = '0;
  logic data_valid = 1'b0;
  logic data_ready;
  logic [AXIS_W-1:0] data = '0;
  logic data_last = 1'b0;
  logic data_bad = 1'b0;
  logic cw_ready;
  logic start;
  logic [PRECOMP_ENTRIES-1:0][PRECOMP_W-1:0] precomp_table;
  logic drop = 1'b0;
  logic done;
  logic done_short;
  logic busy;
  logic write_gate = 1'b0;
  logic [LANES-1:0] write_nrz;
  logic [LANES-1:0][PRECOMP_W-1:0] write_precomp;

  logic [AXIS_W-1:0] sector_data[SECTORS][USER_BEATS];
  logic [LFSR_W-1:0] sector_seed[SECTORS];
  logic [TAG_W-1:0] sector_tag[SECTORS];
  logic [LANES-1:0] reference_nrz[SECTOR_CYCLES];
  logic [LANES-1:0][PRECOMP_W-1:0] reference_precomp[SECTOR_CYCLES];

  int unsigned cycle;
  int unsigned errors;
  int unsigned done_count;
  int unsigned done_cycle;
  int unsigned last_beat_cycle;
  int unsigned last_gate_edge;
  string out_dir;
  bit port_hold;

  // Sequencer stand-in for the write start
  logic gate_sampled;
  logic gate_sampled_d;
  logic start_q;

  kr_wrf dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_rst_n        (port_rst_n),
      .seq_wrf_hdr_valid (hdr_valid),
      .seq_wrf_hdr_ready (hdr_ready),
      .seq_wrf_hdr       (hdr),
      .seq_wrf_data_valid(data_valid),
      .seq_wrf_data_ready(data_ready),
      .seq_wrf_data      (data),
      .seq_wrf_data_last (data_last),
      .seq_wrf_data_bad  (data_bad),
      .wrf_seq_cw_ready  (cw_ready),
      .seq_wrf_start     (start),
      .seq_wrf_precomp   (precomp_table),
      .seq_wrf_drop      (drop),
      .wrf_seq_done      (done),
      .wrf_seq_done_short(done_short),
      .wrf_seq_busy      (busy),
      .write_gate        (write_gate),
      .write_nrz         (write_nrz),
      .write_precomp     (write_precomp)
  );

  always #2 clk = !clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_sampled   <= 1'b0;
      gate_sampled_d <= 1'b0;
      start_q        <= 1'b0;
    end else begin
      gate_sampled   <= write_gate;
      gate_sampled_d <= gate_sampled;
      start_q        <= gate_sampled && !gate_sampled_d && cw_ready;
    end
  end

  assign start = start_q;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  always @(negedge clk) begin
    if (done) begin
      done_count <= done_count + 1;
      done_cycle <= cycle;
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Sector content
  task automatic make_sector(input int index);
    sector_seed[index] = $urandom();
    if (sector_seed[index] == 0) sector_seed[index] = 1;
    sector_tag[index] = $urandom();
    for (int beat = 0; beat < int'(USER_BEATS); beat++) begin
      sector_data[index][beat] = {$urandom(), $urandom(), $urandom(), $urandom()};
    end
  endtask

  task automatic dump_sector_input(input int index, input string name);
    int fd;
    fd = $fopen({out_dir, "/", name, "_in.txt"}, "w");
    if (fd == 0) begin
      fail({"cannot write ", out_dir});
      return;
    end
    $fdisplay(fd, "%08x %08x", sector_seed[index], sector_tag[index]);
    $fdisplay(fd, "%012x", precomp_table);
    for (int beat = 0; beat < int'(USER_BEATS); beat++)
      $fdisplay(fd, "%032x", sector_data[index][beat]);
    $fclose(fd);
  endtask

  // Header and beats with random gaps. bad_at >= 0 ends the sector there with last and bad.
  task automatic send_sector(input int index, input int bad_at = -1, input bit bad_missing_last = 0,
                             input int drop_at = -1);
    hdr_valid <= 1'b1;
    hdr.seed <= sector_seed[index];
    hdr.lba_tag <= sector_tag[index];
    while (!hdr_ready) @(negedge clk);
    @(negedge clk);
    hdr_valid <= 1'b0;
    for (int beat = 0; beat < int'(USER_BEATS); beat++) begin
      while ($urandom_range(
          3
      ) == 0) begin
        data_valid <= 1'b0;
        @(negedge clk);
      end
      data_valid <= 1'b1;
      data <= sector_data[index][beat];
      data_last <= (beat == int'(USER_BEATS) - 1) || (beat == bad_at);
      data_bad <= (beat == bad_at) || (bad_missing_last && beat == int'(USER_BEATS) - 1);
      if (bad_missing_last && beat == int'(USER_BEATS) - 1) data_last <= 1'b0;
      if (beat == drop_at) begin
        fork
          pulse_drop();
        join_none
      end
      while (!data_ready) @(negedge clk);
      @(negedge clk);
      last_beat_cycle = cycle;
      if (beat == bad_at) break;
    end
    data_valid <= 1'b0;
    data_last  <= 1'b0;
    data_bad   <= 1'b0;
  endtask

  task automatic pulse_drop();
    drop <= 1'b1;
    @(negedge clk);
    drop <= 1'b0;
  endtask

  task automatic wait_ready(input int unsigned limit);
    int unsigned count;
    count = 0;
    while (!cw_ready) begin
      @(negedge clk);
      count++;
      if (count > limit) begin
        fail("codeword never became ready");
        return;
      end
    end
  endtask

  // Write gate for gate_cycles, capturing the sector. Returns the number of groups sent.
  task automatic write_sector(input string name, input int unsigned gate_cycles,
                              input bit compare_reference = 0, input bit keep_reference = 0);
    int unsigned edge_e;
    int unsigned fall_edge;
    int fd;
    bit short_expected;
    int unsigned first_zero;
    int done_before;
    done_before = done_count;
    edge_e = cycle + 1;
    last_gate_edge = edge_e;
    write_gate <= 1'b1;
    fd = $fopen({out_dir, "/", name, "_out.txt"}, "w");
    if (fd == 0) fail({"cannot write ", out_dir});
    fork
      begin
        wait_cycles(gate_cycles);
        write_gate <= 1'b0;
      end
    join_none
    // gate falls at the negedge after gate_cycles negedges, first low sample at the next edge
    fall_edge = edge_e + gate_cycles;
    short_expected = fall_edge <= edge_e + SECTOR_CYCLES - 1;
    first_zero = short_expected ? fall_edge + WRITE_LATENCY : edge_e + WRITE_LATENCY + SECTOR_CYCLES;
    while (cycle < edge_e + WRITE_LATENCY + SECTOR_CYCLES + 8) begin
      @(negedge clk);
      if (cycle == edge_e + WRITE_LATENCY - 1 && (write_nrz != 0 || write_precomp != 0))
        fail($sformatf("%s: output before the first group", name));
      if (cycle >= edge_e + WRITE_LATENCY && cycle < first_zero) begin
        int unsigned k;
        k = cycle - edge_e - WRITE_LATENCY;
        $fdisplay(fd, "%02x %06x", write_nrz, write_precomp);
        if (k == 0 && write_nrz != 8'b0011_0011)
          fail($sformatf("%s: first group %02x is not the preamble", name, write_nrz));
        if (keep_reference) begin
          reference_nrz[k] = write_nrz;
          reference_precomp[k] = write_precomp;
        end
        if (compare_reference && (write_nrz != reference_nrz[k] ||
                                  write_precomp != reference_precomp[k]))
          fail($sformatf("%s: group %0d differs from the full sector", name, k));
      end
      if (cycle >= first_zero && (write_nrz != 0 || write_precomp != 0))
        fail($sformatf("%s: output %02x at edge %0d after the end", name, write_nrz, cycle - edge_e
             ));
    end
    $fclose(fd);
    wait_cycles(4);
    if (done_count != done_before + 1)
      fail($sformatf("%s: %0d done pulses", name, done_count - done_before));
    else if (done_cycle != first_zero)
      fail($sformatf(
           "%s: done at edge E+%0d, expected E+%0d", name, done_cycle - edge_e, first_zero - edge_e
           ));
    if (busy) fail($sformatf("%s: still busy", name));
    while (write_gate) @(negedge clk);
    $display("%s: gate %0d cycles, %s, done at E+%0d", name, gate_cycles,
             short_expected ? "short" : "full", done_cycle - edge_e);
  endtask

  always @(negedge clk) begin
    if (done && done_short) $display("done_short at cycle %0d", cycle);
  end

  initial begin
    int unsigned encode_cycles;
    int unsigned ready_cycles;
    int unsigned mark;
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    port_hold = $test$plusargs("port_hold");
    for (int i = 0; i < int'(PRECOMP_ENTRIES); i++) precomp_table[i] = PRECOMP_W'(i * 5 + 3);
    for (int i = 0; i < int'(SECTORS); i++) make_sector(i);
    // Sectors 2, 3 and 16 repeat sector 0 for the early gate falls
    for (int i = 2; i < int'(SECTORS); i++) begin
      if (i <= 3 || i == 16) begin
        sector_data[i] = sector_data[0];
        sector_seed[i] = sector_seed[0];
        sector_tag[i]  = sector_tag[0];
      end
    end
    cycle = 0;
    errors = 0;
    done_count = 0;

    wait_cycles(5);
    port_rst_n <= 1'b1;
    rst_n <= 1'b1;
    wait_cycles(3);

    // Encode latency
    send_sector(0);
    mark = cycle;
    fork
      begin
        while (!dut.encode_done) @(negedge clk);
        encode_cycles = cycle - last_beat_cycle;
      end
    join_none
    wait_ready(2000);
    ready_cycles = cycle - last_beat_cycle;
    $display("encode: last beat to parity written %0d cycles, to cw_ready %0d cycles",
             encode_cycles, ready_cycles);

    // Back to back: sector 1 arrives and encodes while sector 0 is written
    dump_sector_input(0, "s00");
    dump_sector_input(1, "s01");
    fork
      begin
        write_sector("s00", SECTOR_CYCLES + 40, 0, 1);
        while (cycle + 1 < last_gate_edge + FULL_RATE_CYCLES) @(negedge clk);
        write_sector("s01", SECTOR_CYCLES + 200);
      end
      begin
        wait_cycles(10);
        send_sector(1);
        while (!dut.encode_done) @(negedge clk);
        if (!busy) fail("sector 1 not encoded while sector 0 is written");
        else $display("sector 1 encoded at cycle %0d while sector 0 is written", cycle);
        wait_ready(5000);
        if (!busy) fail("sector 1 not ready before sector 0 ends");
        send_sector(2);
      end
    join

    // Early gate fall, compared with the full sector of the same content
    wait_ready(3000);
    write_sector("s02", 1000, 1, 0);
    wait_cycles(20);
    send_sector(3);
    wait_ready(3000);
    write_sector("s03short", 4713, 1, 0);
    wait_cycles(20);
    send_sector(16);
    wait_ready(3000);
    write_sector("s16one", 1, 1, 0);
    wait_cycles(20);
    send_sector(4);
    wait_ready(3000);
    write_sector("s04last", SECTOR_CYCLES, 0, 0);
    dump_sector_input(4, "s04last");

    // Discarded sectors: bad last beat, early last, missing last
    send_sector(5, 255);
    send_sector(6, 100);
    send_sector(7, -1, 1);
    send_sector(8);
    wait_ready(3000);
    dump_sector_input(8, "s08");
    write_sector("s08", SECTOR_CYCLES + 10);

    // Drops: while receiving, of a ready codeword, and before the header
    wait_cycles(10);
    send_sector(9, -1, 0, 50);
    send_sector(10);
    wait_ready(3000);
    dump_sector_input(10, "s10");
    write_sector("s10", SECTOR_CYCLES + 10);
    send_sector(11);
    wait_ready(3000);
    pulse_drop();
    wait_cycles(3);
    if (cw_ready) fail("dropped codeword still ready");
    pulse_drop();
    send_sector(12);
    wait_cycles(300);
    if (cw_ready) fail("codeword dropped before its header is ready");
    send_sector(13);
    wait_ready(3000);
    dump_sector_input(13, "s13");
    write_sector("s13", SECTOR_CYCLES + 10);

    // Drop of a staged codeword while another one is written
    send_sector(17);
    wait_ready(3000);
    dump_sector_input(17, "s17");
    fork
      write_sector("s17", SECTOR_CYCLES + 10);
      begin
        wait_cycles(10);
        send_sector(18);
        wait_ready(6000);
        if (!busy) fail("sector 18 not staged while sector 17 is written");
        pulse_drop();
        wait_cycles(3);
        if (cw_ready) fail("dropped codeword still ready");
      end
    join
    send_sector(19);
    wait_ready(3000);
    dump_sector_input(19, "s19");
    write_sector("s19", SECTOR_CYCLES + 10);

    // Drop during encoding, then two drops ahead of their sectors
    send_sector(20);
    wait_cycles(20);
    if (!dut.encode_busy) fail("encoder not busy 20 cycles after the last beat");
    pulse_drop();
    pulse_drop();
    pulse_drop();
    send_sector(21);
    send_sector(22);
    send_sector(23);
    wait_ready(3000);
    dump_sector_input(23, "s23");
    write_sector("s23", SECTOR_CYCLES + 10);

    // Port reset held through the rest of a sector while the core runs, as
    // during a channel reset with clk_host stopped. The sector runs out behind
    // the port, and the port stays at zero until the core reset and after it.
    if (port_hold) begin
      int unsigned done_before;
      int unsigned held_faults;
      send_sector(14);
      wait_ready(3000);
      done_before = done_count;
      held_faults = 0;
      write_gate <= 1'b1;
      wait_cycles(300);
      port_rst_n <= 1'b0;
      #1;
      if (write_nrz != 0 || write_precomp != 0) fail("port reset did not clear the output at once");
      while (done_count == done_before && cycle < WATCHDOG) begin
        @(negedge clk);
        if (write_nrz != 0 || write_precomp != 0) held_faults++;
      end
      if (done_short) fail("sector behind the held port ended short");
      wait_cycles(20);
      rst_n <= 1'b0;
      write_gate <= 1'b0;
      wait_cycles(8);
      port_rst_n <= 1'b1;
      rst_n <= 1'b1;
      repeat (200) begin
        @(negedge clk);
        if (write_nrz != 0 || write_precomp != 0) held_faults++;
      end
      if (held_faults != 0)
        fail($sformatf("%0d output groups while the port was held", held_faults));
      if (busy || cw_ready) fail("state left after the held port's reset");
      $display("port held through a sector");
    end

    // Reset in the middle of a sector, then a header in the first cycle after it
    send_sector(14);
    wait_ready(3000);
    write_gate <= 1'b1;
    wait_cycles(2000);
    port_rst_n <= 1'b0;
    #1;
    if (write_nrz != 0 || write_precomp != 0) fail("port reset did not clear the output at once");
    wait_cycles(3);
    rst_n <= 1'b0;
    write_gate <= 1'b0;
    wait_cycles(4);
    port_rst_n <= 1'b1;
    rst_n <= 1'b1;
    if (write_nrz != 0 || busy || cw_ready) fail("state left after reset");
    fork
      send_sector(15);
    join_none
    @(negedge clk);
    if (!hdr_ready || !hdr_valid) fail("header not taken in the first cycle after reset");
    wait fork;
    wait_ready(3000);
    dump_sector_input(15, "s15");
    write_sector("s15", SECTOR_CYCLES + 10);

    wait_cycles(20);
    $display("write formatter testbench: %0d errors, %0d cycles", errors, cycle);
    if (errors != 0) $error("FAILED");
    else $display("PASS kr_wrf_tb");
    $finish;
  end

endmodule
