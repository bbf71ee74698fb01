// Error, deadline, reset and zone-frequency tests, included inside kr_tb

// An error test runs the operation list of error_case.py. It adds the codes
// from 0x60 on below and hands all others to the mixed-test interpreter.
localparam logic [7:0] EOP_CALIBRATE = 8'h60;
localparam logic [7:0] EOP_AIM_START = 8'h61;
localparam logic [7:0] EOP_AIM_WRITEBACK = 8'h63;
localparam logic [7:0] EOP_SEEN = 8'h64;
localparam logic [7:0] EOP_SEEN_CLEAR = 8'h65;
localparam logic [7:0] EOP_PULSE_GATE = 8'h66;
localparam logic [7:0] EOP_REPLAY_TIMING = 8'h67;

// Events counted by the probes, for EOP_SEEN
localparam int SEEN_DEADLINE_RECEIVING = 0;
localparam int SEEN_DEADLINE_ROUND = 1;
localparam int SEEN_DEADLINE_PASS = 2;
localparam int SEEN_DEADLINE_WAITING = 3;
localparam int SEEN_DEADLINE_AFTER_LAST = 4;
localparam int SEEN_FREE_DEADLINE = 5;
localparam int SEEN_CH_RESET_DECODING = 6;
localparam int SEEN_HOST_RESET_DECODING = 7;
localparam int SEEN_HOST_RESET_IN_PACKET = 8;
localparam int SEEN_FREQ_AT_START = 9;
localparam int SEEN_FREQ_AT_WRITEBACK = 10;
localparam int SEEN_FREQ_OTHER_ZONE = 11;
localparam int SEEN_KINDS = 12;

// Edges from a drive of the read gate to the event that it causes, and from
// an APB write started after a clk_host edge to the channel's register write.
// The gate offsets are measured on every read gate of the test, the APB
// offset by EOP_CALIBRATE just before it is used.
int error_start_offset = -1;
int error_writeback_offset = -1;
int error_apb_offset = -1;
longint unsigned error_rise_cycle;
longint unsigned error_apb_cycle;
longint unsigned error_freq_write_cycle;
bit error_apb_pending;
bit error_cpl_open_q;
int error_seen[SEEN_KINDS];

// Every gate edge is driven just after a clk_ch edge
always @(read_gate) begin
  if (read_gate === 1'b1) error_rise_cycle = ch_cycle;
end

// A completion packet open at the port, from its handshakes
always @(posedge clk_host) begin
  if (cpl_axis_tvalid === 1'b1 && cpl_axis_tready === 1'b1)
    error_cpl_open_q <= cpl_axis_tlast !== 1'b1;
end

function automatic bit error_test_exists(input string name);
  return name.substr(0, 3) == "err_";
endfunction

// Edges that sample the sector pulse, the last replayed word at the front
// end's input and the read gate's first high cycle. They are taken in the
// probe block below, because a process of their own would shift the random
// stream of every process declared after it. A gate-level build declares
// them for the task that reads them, and never sets them.
longint unsigned error_pulse_edge;
longint unsigned error_last_word_edge;
longint unsigned error_gate_edge;
bit error_gate_sampled_q;

// Probes inside the block time the zone-frequency writes and tell which
// event a test reached. A gate-level netlist has none of them.
`ifndef KR_GATE_LEVEL
logic [DECODERS-1:0] error_decoding_q;

always @(posedge clk_ch) begin
  if (error_test_exists(test_name) && rst_ch_n === 1'b1) begin
    if (dut.u_seq.u_regs.seq_rx_start === 1'b1 && dut.u_seq.u_regs.seq_rx_replay !== 1'b1)
      error_start_offset <= int'(ch_cycle - error_rise_cycle);
    if (dut.tr_seq_freq_valid === 1'b1) error_writeback_offset <= int'(ch_cycle - error_rise_cycle);
    if (dut.u_seq.u_regs.zone_freq_write === 1'b1) begin
      error_freq_write_cycle <= ch_cycle;
      if (error_apb_pending) begin
        error_apb_offset  <= int'(ch_cycle - error_apb_cycle);
        error_apb_pending <= 1'b0;
      end
      if (dut.u_seq.u_regs.seq_rx_start === 1'b1 && dut.u_seq.u_regs.seq_rx_replay !== 1'b1 &&
          dut.u_seq.u_regs.zone_freq_zone === dut.u_seq.u_regs.seq_rx_zone)
        error_seen[SEEN_FREQ_AT_START]++;
      if (dut.tr_seq_freq_valid === 1'b1 && dut.u_seq.u_regs.writeback_armed_q === 1'b1 &&
          dut.u_seq.u_regs.zone_freq_zone === dut.u_seq.u_regs.writeback_zone_q)
        error_seen[SEEN_FREQ_AT_WRITEBACK]++;
      if (dut.u_seq.u_regs.writeback_armed_q === 1'b1 &&
          dut.u_seq.u_regs.zone_freq_zone !== dut.u_seq.u_regs.writeback_zone_q)
        error_seen[SEEN_FREQ_OTHER_ZONE]++;
    end
    if (servo_sector_pulse === 1'b1) error_pulse_edge = ch_cycle;
    if (dut.adapt_fe_replay_valid === 1'b1) error_last_word_edge = ch_cycle;
    if (read_gate === 1'b1 && !error_gate_sampled_q) error_gate_edge = ch_cycle;
  end
  error_gate_sampled_q = read_gate === 1'b1;
end

// Deadline outcomes and slot releases, as the scheduler's cover points see them
always @(posedge clk_ch) begin
  if (error_test_exists(test_name) && rst_ch_n === 1'b1) begin
    if (|dut.u_sched.u_jobs.u_cover.deadline_receiving) error_seen[SEEN_DEADLINE_RECEIVING]++;
    if (|dut.u_sched.u_jobs.u_cover.deadline_decoder_round) error_seen[SEEN_DEADLINE_ROUND]++;
    if (|dut.u_sched.u_jobs.u_cover.deadline_global_pass) error_seen[SEEN_DEADLINE_PASS]++;
    if (|dut.u_sched.u_jobs.u_cover.deadline_waiting) error_seen[SEEN_DEADLINE_WAITING]++;
    if (|dut.u_sched.u_jobs.u_cover.deadline_after_last_round)
      error_seen[SEEN_DEADLINE_AFTER_LAST]++;
    error_seen[SEEN_FREE_DEADLINE] += $countones(dut.u_sched.u_jobs.u_cover.free_deadline);
  end
  error_decoding_q <= dut.ldpc_sched_busy;
end

// Resets that find a decoder busy, or a completion packet open at the port
always @(negedge rst_ch_n) begin
  if (error_test_exists(test_name) && ch_cycle != 0 && error_decoding_q != '0)
    error_seen[SEEN_CH_RESET_DECODING]++;
end

always @(negedge rst_host_n) begin
  if (error_test_exists(test_name) && host_cycle != 0) begin
    if (error_decoding_q != '0) error_seen[SEEN_HOST_RESET_DECODING]++;
    if (error_cpl_open_q) error_seen[SEEN_HOST_RESET_IN_PACKET]++;
    $display("kr_tb: host reset with decoders busy %b and a completion packet open %b",
             error_decoding_q, error_cpl_open_q);
  end
end

// Job states for tuning a case, with +job_log
always @(posedge clk_ch) begin
  if (error_test_exists(test_name) && $test$plusargs("job_log") && rst_ch_n === 1'b1) begin
    for (int j = 0; j < $size(dut.u_sched.u_jobs.u_cover.state); j++) begin
      if (dut.u_sched.u_jobs.u_cover.state[j] !== dut.u_sched.u_jobs.u_cover.state_q[j] ||
          dut.u_sched.u_jobs.u_cover.expire[j] === 1'b1)
        $display(
            "kr_tb: cycle %0d job %0d state %0d expire %b",
            ch_cycle,
            j,
            dut.u_sched.u_jobs.u_cover.state[j],
            dut.u_sched.u_jobs.u_cover.expire[j]
        );
    end
  end
end
`endif

// APB write started just after a clk_host edge, with no idle cycles
task automatic error_apb_write(input int index, input logic [11:0] addr, input logic [31:0] data);
  logic slverr;
  int   saved_gap;
  saved_gap   = apb_gap_max;
  apb_gap_max = 0;
  apb_write(addr, data, 4'hF, slverr);
  apb_gap_max = saved_gap;
  if (slverr !== 1'b0) write_fail(index, $sformatf("APB write 0x%03h = %08h refused", addr, data));
endtask

// Edges from the APB start to the channel's write, measured on a write of addr
task automatic error_calibrate(input int index, input logic [11:0] addr, input logic [31:0] data);
  @(posedge clk_host);
  #(DRIVE_SKEW);
  error_apb_cycle   = ch_cycle;
  error_apb_pending = 1'b1;
  error_apb_offset  = -1;
  error_apb_write(index, addr, data);
  wait_ch(4);
  if (error_apb_offset < 0)
    $fatal(1, "error op %0d: no channel write seen for 0x%03h", index, addr);
  $display("kr_tb: APB write lands %0d edges after its start", error_apb_offset);
endtask

// Gate edge driven just after the clk_ch edge that moves ch_cycle to cycle
task automatic error_gate_at(input longint unsigned cycle, input logic level);
  while (ch_cycle < cycle) begin
    @(posedge clk_ch);
    #(DRIVE_SKEW);
  end
  if (ch_cycle != cycle) $fatal(1, "gate edge planned for cycle %0d, now %0d", cycle, ch_cycle);
  read_gate <= level;
endtask

// APB write of data to addr and a read gate edge, placed so that the channel
// takes the write in the cycle of the event that the edge causes, edge_offset
// edges after it
task automatic error_aim(input int index, input logic [11:0] addr, input logic [31:0] data,
                         input logic level, input int edge_offset);
  longint unsigned now;
  longint unsigned target;
  int host_waits;
  if (error_apb_offset < 0 || edge_offset < 0)
    $fatal(
        1,
        "error op %0d: offsets not measured (APB %0d, gate %0d)",
        index,
        error_apb_offset,
        edge_offset
    );
  @(posedge clk_host);
  #(DRIVE_SKEW);
  now = ch_cycle;
  host_waits = 0;
  while (2 * host_waits + error_apb_offset - edge_offset < 2) host_waits++;
  target = now + longint'(2 * host_waits + error_apb_offset);
  fork
    error_gate_at(target - longint'(edge_offset), level);
  join_none
  repeat (host_waits) @(posedge clk_host);
  if (host_waits != 0) #(DRIVE_SKEW);
  error_apb_write(index, addr, data);
  wait_ch(4);
  $display("kr_tb: aimed write of 0x%03h taken at cycle %0d, event planned for cycle %0d", addr,
           error_freq_write_cycle, target);
  if (error_freq_write_cycle != target)
    write_fail(index, $sformatf(
               "the write of 0x%03h reached the channel at cycle %0d, not at the event in %0d",
               addr,
               error_freq_write_cycle,
               target
               ));
endtask

task automatic error_aim_start(input int index, input logic [11:0] addr, input logic [31:0] data,
                               input int cycles);
  mixed_read_gate_busy = 1'b1;
  error_aim(index, addr, data, 1'b1, error_start_offset);
  fork
    begin
      while (ch_cycle < error_rise_cycle + longint'(cycles)) @(posedge clk_ch);
      #(DRIVE_SKEW);
      read_gate <= 1'b0;
      mixed_read_gate_busy = 1'b0;
    end
  join_none
endtask

// The write-back comes a fixed number of edges after the gate's rise, at the
// end of the read record, and the host clock's period is not exactly two
// channel periods, so the two clocks drift by about a channel cycle over a
// record. The rise is therefore placed from the edge times of both clocks, so
// that the APB write started at the chosen host edge lands in the cycle of
// the write-back.
longint error_ch_edge_time;

always @(posedge clk_ch) error_ch_edge_time = $time;

task automatic error_aim_writeback(input int index, input logic [11:0] addr,
                                   input logic [31:0] data, input int cycles);
  longint host_edge_time;
  longint unsigned now;
  longint unsigned target;
  longint unsigned rise;
  int host_waits;
  if (error_apb_offset < 0 || error_writeback_offset < 0)
    $fatal(
        1,
        "error op %0d: offsets not measured (APB %0d, write-back %0d)",
        index,
        error_apb_offset,
        error_writeback_offset
    );
  @(posedge clk_host);
  host_edge_time = $time;
  #(DRIVE_SKEW);
  now = ch_cycle;
  host_waits = 0;
  do begin
    host_waits++;
    target = now + longint'(error_apb_offset) + longint'((host_edge_time + host_waits * HOST_PERIOD +
        DRIVE_SKEW - error_ch_edge_time) / CH_PERIOD);
    rise = target - longint'(error_writeback_offset);
  end while (rise < now + 2);
  mixed_read_gate_busy = 1'b1;
  fork
    error_gate_at(rise, 1'b1);
  join_none
  repeat (host_waits) @(posedge clk_host);
  #(DRIVE_SKEW);
  error_apb_write(index, addr, data);
  wait_ch(4);
  $display("kr_tb: aimed write of 0x%03h taken at cycle %0d, write-back planned for cycle %0d",
           addr, error_freq_write_cycle, target);
  if (error_freq_write_cycle != target)
    write_fail(index, $sformatf(
               "the write of 0x%03h reached the channel at cycle %0d, not at the write-back in %0d",
               addr,
               error_freq_write_cycle,
               target
               ));
  while (ch_cycle < error_rise_cycle + longint'(cycles)) @(posedge clk_ch);
  #(DRIVE_SKEW);
  read_gate <= 1'b0;
  mixed_read_gate_busy = 1'b0;
endtask

// Sector pulse and read gate driven pulse_delay and gate_delay edges after the
// same clk_ch edge, so that the gate is first sampled gate_delay - pulse_delay
// edges after the edge that samples the pulse
task automatic error_pulse_gate(input int pulse_delay, input int gate_delay, input int cycles);
  mixed_read_gate_busy = 1'b1;
  @(posedge clk_ch);
  fork
    begin
      repeat (pulse_delay) @(posedge clk_ch);
      #(DRIVE_SKEW);
      servo_sector_pulse <= 1'b1;
      @(posedge clk_ch);
      #(DRIVE_SKEW);
      servo_sector_pulse <= 1'b0;
    end
    begin
      repeat (gate_delay) @(posedge clk_ch);
      #(DRIVE_SKEW);
      read_gate <= 1'b1;
      repeat (cycles) @(posedge clk_ch);
      #(DRIVE_SKEW);
      read_gate <= 1'b0;
      mixed_read_gate_busy = 1'b0;
    end
  join_none
endtask

// The last replayed word taken last_word edges after the pulse, and the gate
// first sampled high gate_lag edges after that word
task automatic error_replay_timing(input int index, input int last_word, input int gate_lag);
  longint measured_word;
  longint measured_gate;
  measured_word = longint'(error_last_word_edge) - longint'(error_pulse_edge);
  measured_gate = longint'(error_gate_edge) - longint'(error_last_word_edge);
  $display(
      "kr_tb: last replayed word %0d edges after the sector pulse, read gate %0d edges after it",
      measured_word, measured_gate);
  if (measured_word != longint'(last_word) || measured_gate != longint'(gate_lag))
    write_fail(index, $sformatf(
               "last replayed word %0d edges after the pulse and gate %0d after it, expected %0d and %0d",
               measured_word,
               measured_gate,
               last_word,
               gate_lag
               ));
endtask

task automatic error_expect_seen(input int index, input int kind, input int low, input int high);
  $display("kr_tb: event %0d seen %0d times", kind, error_seen[kind]);
  if (error_seen[kind] < low || error_seen[kind] > high)
    write_fail(index, $sformatf(
               "event %0d seen %0d times, expected %0d to %0d", kind, error_seen[kind], low, high));
endtask

task automatic error_run_op(input int index, input write_op_t op, output bit done);
  done = 1'b0;
  case (op.code)
    // Address a, value b
    EOP_CALIBRATE: error_calibrate(index, op.a[11:0], op.b);
    // Address a, value b, gate of c cycles
    EOP_AIM_START: error_aim_start(index, op.a[11:0], op.b, int'(op.c));
    // Address a, value b, gate high at least c cycles
    EOP_AIM_WRITEBACK: error_aim_writeback(index, op.a[11:0], op.b, int'(op.c));
    // Event a seen from b to c times
    EOP_SEEN: error_expect_seen(index, int'(op.a), int'(op.b), int'(op.c));
    EOP_SEEN_CLEAR: error_seen[int'(op.a)] = 0;
    // Pulse after a edges, read gate after b edges for c cycles
    EOP_PULSE_GATE: error_pulse_gate(int'(op.a), int'(op.b), int'(op.c));
    // Last replayed word a edges after the pulse, gate b edges after that word
    EOP_REPLAY_TIMING: error_replay_timing(index, int'(op.a), int'(op.b));
    default: mixed_run_op(index, op, done);
  endcase
endtask

task automatic run_error_test(input string name);
  write_op_t op;
  bit done;
  if (!capture_on) $fatal(1, "error test %s needs +case_dir=DIR with the generated files", name);
`ifdef KR_GATE_LEVEL
  $fatal(1, "error test %s probes the RTL hierarchy", name);
`endif
  $readmemh({case_dir, "/ops.hex"}, write_ops);
  $readmemh({case_dir, "/beats.hex"}, write_beats);
  $readmemh({case_dir, "/cpls.hex"}, write_cpls);
  $readmemh({case_dir, "/read_data.hex"}, read_data);
  write_events_fd = $fopen({case_dir, "/events.txt"}, "w");
  if (write_events_fd == 0) $fatal(1, "cannot open %s/events.txt", case_dir);

  done = 1'b0;
  for (int index = 0; index < WRITE_OPS_MAX && !done; index++) begin
    op = write_op_t'(write_ops[index]);
    if ($isunknown(op)) $fatal(1, "ops.hex ends at line %0d without an end operation", index);
    error_run_op(index, op, done);
  end
  if (!done) $fatal(1, "ops.hex has no end operation");

  $fclose(write_events_fd);
  if (write_errors != 0 || read_errors != 0) begin
    $error("%s: %0d checks failed", name, write_errors + read_errors);
    tb_errors += write_errors + read_errors;
  end
  pass();
endtask
