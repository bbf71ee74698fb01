// Read path tests, included inside kr_tb

// A read test runs the operation list of read_case.py. The write operations
// are shared with the write tests, and the codes from 0x20 on belong to reads.
localparam int READ_DATA_MAX = 4096;

localparam logic [7:0] ROP_PLANT_LOAD = 8'h20;
localparam logic [7:0] ROP_READ_GATE = 8'h21;
localparam logic [7:0] ROP_READ_CPL = 8'h22;
localparam logic [7:0] ROP_READ_LOG = 8'h23;
localparam logic [7:0] ROP_PLANT_FLIP = 8'h28;
localparam logic [7:0] ROP_READ_ERASED = 8'h29;
localparam logic [7:0] ROP_CPL_HOLD = 8'h2A;
localparam logic [7:0] ROP_CPL_TAKE = 8'h2B;
localparam logic [7:0] ROP_CUT_RESET = 8'h2C;
localparam logic [7:0] ROP_READ_CUT = 8'h2D;

localparam int STATUS_LSB = 20;
localparam int STATUS_W = 4;
localparam int MARK_LSB = 30;
localparam int MARK_W = 2;
localparam int ERASED_LSB = 32;
localparam int ERASED_W = 16;
localparam int FLIP_SPAN = 32;

logic [AXIS_W-1:0] read_data[READ_DATA_MAX];
int read_data_next;
int read_errors;
int read_log_fd;
logic [AXIS_W-1:0] read_last_status;
int read_cut_taken;
bit read_cut_offered;

function automatic bit read_test_exists(input string name);
  case (name)
    "read_basic", "read_wrong_lba", "read_sm1_err1", "read_sm1_err2", "read_sm2_frames",
        "read_sync_lost", "read_asperity_sm1", "read_cut_output":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

function automatic void read_fail(input int index, input string what);
  read_errors++;
  $error("read op %0d: %s", index, what);
endfunction

// Record bits a + i for every set bit i of mask, as if the capture had held
// them inverted. Precompensation codes are left alone.
task automatic read_flip_bits(input int first_bit, input logic [FLIP_SPAN-1:0] mask);
  for (int offset = 0; offset < FLIP_SPAN; offset++) begin
    if (mask[offset]) begin
      if (first_bit + offset >= plant.written_bits())
        $fatal(
            1,
            "record bit %0d is past the %0d recorded bits",
            first_bit + offset,
            plant.written_bits()
        );
      plant.write_bit[first_bit+offset] ^= 8'd1;
    end
  end
  $display("kr_tb: record bits %0d to %0d flipped under mask %08h", first_bit,
           first_bit + FLIP_SPAN - 1, mask);
endtask

// Erasure count of the last read completion, from low to high
task automatic read_expect_erased(input int index, input int low, input int high);
  int erased;
  if ($isunknown(read_last_status)) $fatal(1, "read op %0d: no read completion to check", index);
  erased = int'(read_last_status[ERASED_LSB+:ERASED_W]);
  if (erased < low || erased > high)
    read_fail(index, $sformatf("%0d erased samples, expected %0d to %0d", erased, low, high));
endtask

// Status beat and, for status OK, the 256 data beats of read_data.hex
task automatic read_expect_cpl(input int index, input int timeout_cycles);
  cpl_pkt_t packet;
  logic [AXIS_W-1:0] expected;
  logic [AXIS_W-1:0] mask;
  logic [STATUS_W-1:0] status;
  int wrong;
  if (write_cpl_next >= WRITE_CPLS_MAX || $isunknown(write_cpls[write_cpl_next]))
    $fatal(1, "cpls.hex has no completion %0d", write_cpl_next);
  {mask, expected} = write_cpls[write_cpl_next];
  status = expected[STATUS_LSB+:STATUS_W];
  cpl_get(packet, timeout_cycles);
  read_last_status = packet.beats[0];
  $display("kr_tb: read completion %032h, %0d beats, at clk_ch cycle %0d", packet.beats[0],
           packet.beats.size(), packet.at_ch_cycle);
  $display("kr_tb: read status %0d, mark %0d, %0d erased samples",
           packet.beats[0][STATUS_LSB+:STATUS_W], packet.beats[0][MARK_LSB+:MARK_W],
           packet.beats[0][ERASED_LSB+:ERASED_W]);
  if (((packet.beats[0] ^ expected) & mask) !== '0)
    read_fail(index, $sformatf(
              "completion %0d: expected status beat %032h under mask %032h, seen %032h",
              write_cpl_next,
              expected,
              mask,
              packet.beats[0]
              ));
  if (packet.tuser_last) read_fail(index, "completion packet closed with tuser set");
  if (status == ST_OK) begin
    if (packet.beats.size() != 1 + USER_BEATS) begin
      read_fail(index, $sformatf(
                "completion %0d: expected %0d beats, seen %0d",
                write_cpl_next,
                1 + USER_BEATS,
                packet.beats.size()
                ));
    end else begin
      wrong = 0;
      for (int beat = 0; beat < USER_BEATS; beat++) begin
        if (packet.beats[1+beat] !== read_data[read_data_next+beat]) begin
          if (wrong < 4)
            read_fail(index, $sformatf(
                      "data beat %0d: expected %032h, seen %032h",
                      beat,
                      read_data[read_data_next+beat],
                      packet.beats[1+beat]
                      ));
          wrong++;
        end
      end
      if (wrong != 0)
        read_fail(index, $sformatf("%0d of %0d data beats differ", wrong, USER_BEATS));
    end
    read_data_next += USER_BEATS;
  end else if (packet.beats.size() != 1) begin
    read_fail(index, $sformatf(
              "completion %0d: status %0d must come alone, seen %0d beats",
              write_cpl_next,
              status,
              packet.beats.size()
              ));
  end
  write_cpl_next++;
endtask

// Release the completion stream until the open packet holds at least the
// given number of beats, then hold it again. The hold acts from the next
// edge, so a beat or two more may be taken.
task automatic read_take_beats(input int index, input int beats, input int timeout_cycles);
  longint unsigned limit;
  limit = ch_cycle + longint'(timeout_cycles);
  cpl_hold(1'b0);
  while (cpl_partial.beats.size() < beats) begin
    if (ch_cycle >= limit || cpl_packets.size() != 0) begin
      read_fail(index, $sformatf(
                "%0d completion beats taken in %0d clk_ch cycles, %0d packets closed, wanted %0d",
                cpl_partial.beats.size(),
                timeout_cycles,
                cpl_packets.size(),
                beats
                ));
      break;
    end
    @(posedge clk_host);
  end
  cpl_hold(1'b1);
  @(posedge clk_host);
  $display("kr_tb: completion held after %0d beats", cpl_partial.beats.size());
endtask

// Channel reset under a held completion stream. The beats taken so far and
// the beat on offer are noted for the check of the cut packet.
task automatic read_cut_reset(input int host_cycles);
  fork
    begin
      @(negedge rst_ch_n);
      read_cut_taken   = cpl_partial.beats.size();
      read_cut_offered = cpl_axis_tvalid === 1'b1;
      $display("kr_tb: channel reset with %0d completion beats taken, tvalid %b", read_cut_taken,
               read_cut_offered);
    end
  join_none
  reset_channel(host_cycles);
endtask

// Cut read completion: the status beat, the data beats taken before the reset
// and the one on offer at the reset, then one closing beat with tuser set and
// zero data
task automatic read_expect_cut(input int index, input int timeout_cycles);
  cpl_pkt_t packet;
  logic [AXIS_W-1:0] expected;
  logic [AXIS_W-1:0] mask;
  int data_beats;
  int extra;
  if (write_cpl_next >= WRITE_CPLS_MAX || $isunknown(write_cpls[write_cpl_next]))
    $fatal(1, "cpls.hex has no completion %0d", write_cpl_next);
  {mask, expected} = write_cpls[write_cpl_next];
  cpl_hold(1'b0);
  cpl_get(packet, timeout_cycles);
  $display("kr_tb: cut completion %032h, %0d beats, tuser %b, at clk_ch cycle %0d",
           packet.beats[0], packet.beats.size(), packet.tuser_last, packet.at_ch_cycle);
  if (((packet.beats[0] ^ expected) & mask) !== '0)
    read_fail(index, $sformatf(
              "cut completion: expected status beat %032h under mask %032h, seen %032h",
              expected,
              mask,
              packet.beats[0]
              ));
  if (!packet.tuser_last) read_fail(index, "cut completion closed without tuser");
  if (packet.beats.size() < 2 || packet.beats[packet.beats.size()-1] !== '0)
    read_fail(index, $sformatf(
              "cut completion: closing beat %032h, expected zero data",
              packet.beats[packet.beats.size()-1]
              ));

  // Beats after the reset: the offered one, if any, and the closing beat
  extra = packet.beats.size() - read_cut_taken;
  if (extra != 1 + int'(read_cut_offered) && !(extra == 2 && !read_cut_offered))
    read_fail(index, $sformatf(
              "cut completion: %0d beats taken before the reset, tvalid %b, %0d beats after",
              read_cut_taken,
              read_cut_offered,
              extra
              ));

  data_beats = packet.beats.size() - 2;
  if (data_beats >= USER_BEATS)
    read_fail(index, $sformatf("cut completion carries %0d data beats", data_beats));
  for (int beat = 0; beat < data_beats && beat < USER_BEATS; beat++) begin
    if (packet.beats[1+beat] !== read_data[read_data_next+beat]) begin
      read_fail(index, $sformatf(
                "cut completion, data beat %0d: expected %032h, seen %032h",
                beat,
                read_data[read_data_next+beat],
                packet.beats[1+beat]
                ));
      break;
    end
  end
  read_data_next += USER_BEATS;
  write_cpl_next++;
endtask

// Completion taken as it comes and written to read_log.txt for the check step,
// a line with the status beat and the beat count, then one line per data beat
task automatic read_log_cpl(input int timeout_cycles);
  cpl_pkt_t packet;
  cpl_get(packet, timeout_cycles);
  $display("kr_tb: read completion %032h, %0d beats, at clk_ch cycle %0d", packet.beats[0],
           packet.beats.size(), packet.at_ch_cycle);
  if (read_log_fd == 0) begin
    read_log_fd = $fopen({case_dir, "/read_log.txt"}, "w");
    if (read_log_fd == 0) $fatal(1, "cannot open %s/read_log.txt", case_dir);
  end
  $fwrite(read_log_fd, "cpl %032h %0d %0d\n", packet.beats[0], packet.beats.size(),
          packet.tuser_last);
  for (int beat = 1; beat < packet.beats.size(); beat++)
    $fwrite(read_log_fd, "%032h\n", packet.beats[beat]);
  $fflush(read_log_fd);
endtask

task automatic read_run_op(input int index, input write_op_t op, output bit done);
  done = 1'b0;
  case (op.code)
    // Capture a, SNR b in 0.01 dB (0 for no noise), plant seed c
    ROP_PLANT_LOAD: begin
      plant.load_capture($sformatf("%s/wcap_%0d.hex", case_dir, op.a), WRITE_LATENCY);
      plant.awgn_on = op.b != 0;
      plant.snr_db = real'(op.b) / 100.0;
      plant.seed = longint'(op.c);
      $display(
          "kr_tb: plant holds %0d bits of capture %0d, SNR %0.2f dB %s, phase %0.3f T, %0.0f ppm",
          plant.written_bits(), op.a, plant.snr_db, plant.awgn_on ? "on" : "off",
          plant.start_phase, plant.freq_ppm);
    end
    ROP_READ_GATE: read_gate_for(int'(op.b));
    ROP_READ_CPL: read_expect_cpl(index, int'(op.b));
    ROP_READ_LOG: read_log_cpl(int'(op.b));
    // Record bit a, mask b
    ROP_PLANT_FLIP: read_flip_bits(int'(op.a), op.b);
    // Erasure count from b to c
    ROP_READ_ERASED: read_expect_erased(index, int'(op.b), int'(op.c));
    ROP_CPL_HOLD: cpl_hold(op.a[0]);
    // Open packet to b beats, timeout c
    ROP_CPL_TAKE: read_take_beats(index, int'(op.b), int'(op.c));
    ROP_CUT_RESET: read_cut_reset(int'(op.b));
    ROP_READ_CUT: read_expect_cut(index, int'(op.b));
    default: write_run_op(index, op, done);
  endcase
endtask

task automatic run_read_test(input string name);
  write_op_t op;
  bit done;
  if (!capture_on) $fatal(1, "read test %s needs +case_dir=DIR with the generated files", name);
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
    read_run_op(index, op, done);
  end
  if (!done) $fatal(1, "ops.hex has no end operation");

  $fclose(write_events_fd);
  if (read_log_fd != 0) $fclose(read_log_fd);
  if (write_errors != 0 || read_errors != 0) begin
    $error("%s: %0d checks failed", name, write_errors + read_errors);
    $finish;
  end
  pass();
endtask
