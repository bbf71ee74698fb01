// System tests, included inside kr_tb

// A system test runs the operation list of system_case.py. It adds plant
// knobs, a completion logger that runs beside the gates, and a record of the
// true sampling phase of every read, and hands all other codes to the read
// and write interpreters.
localparam logic [7:0] SOP_PLANT_SET = 8'h40;
localparam logic [7:0] SOP_LOG_START = 8'h41;
localparam logic [7:0] SOP_LOG_WAIT = 8'h42;
localparam logic [7:0] SOP_PHASE_LOG = 8'h43;
localparam logic [7:0] SOP_REG_LOG = 8'h44;
localparam logic [7:0] SOP_TRAILING = 8'h45;
localparam logic [7:0] SOP_SERVO_PLAN = 8'h46;
localparam logic [7:0] SOP_SERVO_START = 8'h47;
localparam logic [7:0] SOP_SERVO_FALL_WAIT = 8'h48;

// Plant knobs of SOP_PLANT_SET, each an integer in the unit named
localparam int KNOB_JITTER = 1;  // 0.001% of T
localparam int KNOB_FREQ = 2;  // ppm
localparam int KNOB_PHASE = 3;  // 0.0001 T
localparam int KNOB_ASPERITY_START = 4;  // record bits
localparam int KNOB_ASPERITY_LENGTH = 5;  // bits
localparam int KNOB_ASPERITY_AMP = 6;  // 0.001 of the amplitude, 0 for none
localparam int KNOB_GATE_OFFSET = 7;  // bits from the gate to the first preamble bit

// Phase record: preamble window, tracking span and the window of the lock check
localparam int PHASE_ACQ_FIRST = 128;
localparam int PHASE_ACQ_LAST = 191;
localparam int PHASE_TRACK_FIRST = 192;
localparam int PHASE_TRACK_LAST = 37711;
localparam int PHASE_WINDOW_BITS = 1024;
localparam int PHASE_WINDOWS = PHASE_TRACK_LAST / PHASE_WINDOW_BITS + 1;

// The loop coasts through an asperity by design, so the span of the asperity
// and the bits after it in which the front end recovers are left out
localparam int PHASE_ASPERITY_SETTLE = 128;

int system_phase_fd;
int system_timeline_fd;
bit system_log_busy;
int system_log_taken;

// Busy cycles of each engine, from the first read gate to the last cycle
// that any engine was busy, for the loads that the check step prints
longint unsigned system_engine_busy[DECODERS+1];
longint unsigned system_first_gate;
longint unsigned system_last_busy;
bit system_gate_seen;

// The engines are probed inside the design, which a gate-level netlist does
// not have, so the gate-level build leaves the count out
`ifndef KR_GATE_LEVEL
always @(posedge clk_ch) begin
  logic [DECODERS:0] busy;
  for (int d = 0; d < DECODERS; d++) busy[d] = dut.ldpc_sched_busy[d];
  busy[DECODERS] = |dut.u_sched.u_jobs.u_engines.u_bank.busy_q;
  if (read_gate && !system_gate_seen) begin
    system_gate_seen  = 1'b1;
    system_first_gate = ch_cycle;
  end
  if (system_gate_seen) begin
    for (int e = 0; e <= DECODERS; e++) begin
      if (busy[e] === 1'b1) system_engine_busy[e]++;
    end
    if (busy != '0) system_last_busy = ch_cycle;
  end
end
`endif

function automatic bit system_test_exists(input string name);
  return name.substr(0, 3) == "sys_";
endfunction

task automatic system_plant_set(input int knob, input int value);
  case (knob)
    KNOB_JITTER: plant.jitter_pct = real'(value) / 1000.0;
    KNOB_FREQ: plant.freq_ppm = real'(value);
    KNOB_PHASE: plant.start_phase = real'(value) / 10000.0;
    KNOB_ASPERITY_START: plant.asperity_start = value;
    KNOB_ASPERITY_LENGTH: plant.asperity_length = value;
    KNOB_ASPERITY_AMP: begin
      plant.asperity_amp = real'(value) / 1000.0;
      plant.asperity_on  = value != 0;
    end
    KNOB_GATE_OFFSET: plant.gate_offset = value;
    default: $fatal(1, "system test: unknown plant knob %0d", knob);
  endcase
  $display("kr_tb: plant knob %0d set to %0d", knob, value);
endtask

// Timeline of the run for the check step: read gates, completions and
// register values, each with its clk_ch cycle
task automatic system_timeline(input string line);
  if (system_timeline_fd == 0) begin
    system_timeline_fd = $fopen({case_dir, "/timeline.txt"}, "w");
    if (system_timeline_fd == 0) $fatal(1, "cannot open %s/timeline.txt", case_dir);
    $fwrite(system_timeline_fd, "ready_pct %0d\n", cpl_ready_pct);
  end
  $fwrite(system_timeline_fd, "%s\n", line);
  $fflush(system_timeline_fd);
endtask

// Completions taken as they come, beside the gates, and written to
// read_log.txt for the check step
task automatic system_log_cpl(input int timeout_cycles);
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
  system_timeline($sformatf("cpl %0d %032h %0d", packet.at_ch_cycle, packet.beats[0],
                            packet.beats.size()));
endtask

task automatic system_log_start(input int packets, input int timeout_cycles);
  system_log_busy  = 1'b1;
  system_log_taken = 0;
  fork
    begin
      for (int packet = 0; packet < packets; packet++) begin
        system_log_cpl(timeout_cycles);
        system_log_taken++;
      end
      system_log_busy = 1'b0;
    end
  join_none
endtask

// Register value for the check step, which judges it against the rules
task automatic system_reg_log(input logic [11:0] addr);
  logic [31:0] data;
  logic slverr;
  apb_read(addr, data, slverr);
  system_timeline($sformatf("reg %03h %08h %0d", addr, data, slverr));
endtask

// Sampling position of every sample of the last playback, less the sample
// number, so that the check step can apply the lock rule to the whole record
task automatic system_phase_dump(input int samples);
  int fd;
  string path;
  path = $sformatf("%s/phase_%0d.txt", case_dir, plant.playbacks() - 1);
  fd = $fopen(path, "w");
  if (fd == 0) $fatal(1, "cannot open %s", path);
  for (int sample = 0; sample < samples; sample++)
    $fwrite(fd, "%0.6f\n", plant.sample_position(sample) - real'(sample));
  $fclose(fd);
endtask

// True sampling phase of the last playback, from the plant's record. A line
// holds the playback, the RMS error over the preamble window and over the
// tracking span, the worst RMS of a 1,024-bit window of the span with its
// first bit, and the bits slipped between the first and last sample of the
// span. A sample of bit b in lock has its position near b + 0.5, so a slip
// shows as a whole-bit change of position minus sample number. Samples under
// the asperity and PHASE_ASPERITY_SETTLE bits after it are not counted.
task automatic system_phase_log();
  real acq_sum;
  real track_sum;
  real window_sum[PHASE_WINDOWS];
  int window_count[PHASE_WINDOWS];
  int acq_count;
  int track_count;
  real worst;
  int worst_bit;
  real first_offset;
  real last_offset;
  bit first_seen;
  int samples;

  acq_sum = 0.0;
  track_sum = 0.0;
  acq_count = 0;
  track_count = 0;
  first_seen = 1'b0;
  first_offset = 0.0;
  last_offset = 0.0;
  for (int window = 0; window < PHASE_WINDOWS; window++) begin
    window_sum[window]   = 0.0;
    window_count[window] = 0;
  end

  samples = plant.recorded_samples();
  for (int sample = 0; sample < samples; sample ++) begin
    real position;
    real error;
    int  bit_index;
    position = plant.sample_position(sample);
    bit_index = int'($floor(position));
    error = plant.phase_error(sample);
    if (plant.taken_asperity_on && position >= plant.taken_asperity_start &&
        position < plant.taken_asperity_end + real'(PHASE_ASPERITY_SETTLE))
      continue;
    if (bit_index >= PHASE_ACQ_FIRST && bit_index <= PHASE_ACQ_LAST) begin
      acq_sum += error * error;
      acq_count++;
    end
    if (bit_index >= PHASE_TRACK_FIRST && bit_index <= PHASE_TRACK_LAST) begin
      track_sum += error * error;
      track_count++;
      window_sum[bit_index/PHASE_WINDOW_BITS] += error * error;
      window_count[bit_index/PHASE_WINDOW_BITS]++;
      if (!first_seen) first_offset = position - real'(sample);
      first_seen  = 1'b1;
      last_offset = position - real'(sample);
    end
  end

  worst = 0.0;
  worst_bit = 0;
  for (int window = 0; window < PHASE_WINDOWS; window++) begin
    if (window_count[window] >= PHASE_WINDOW_BITS / 2) begin
      real rms;
      rms = $sqrt(window_sum[window] / real'(window_count[window]));
      if (rms > worst) begin
        worst = rms;
        worst_bit = window * PHASE_WINDOW_BITS;
      end
    end
  end

  if (system_phase_fd == 0) begin
    system_phase_fd = $fopen({case_dir, "/phase_log.txt"}, "w");
    if (system_phase_fd == 0) $fatal(1, "cannot open %s/phase_log.txt", case_dir);
  end
  $fwrite(system_phase_fd, "phase %0d %0d %0.6f %0.6f %0.6f %0d %0d\n", plant.playbacks() - 1,
          samples, acq_count == 0 ? -1.0 : $sqrt(acq_sum / real'(acq_count)),
          track_count == 0 ? -1.0 : $sqrt(track_sum / real'(track_count)), worst, worst_bit,
          int'($floor(last_offset - first_offset + 0.5)));
  $fflush(system_phase_fd);
  if ($test$plusargs("phase_dump")) system_phase_dump(samples);
  $display(
      "kr_tb: playback %0d, RMS phase error %0.2f%% T over the preamble window, %0.2f%% T tracking",
      plant.playbacks() - 1, acq_count == 0 ? -1.0 : 100.0 * $sqrt(acq_sum / real'(acq_count)),
      track_count == 0 ? -1.0 : 100.0 * $sqrt(track_sum / real'(track_count)));
endtask

// Servo schedule of the gate-gap tests. The sector pulses and read gates of
// the whole run are planned ahead and driven by one process that counts
// clk_ch edges from its start, so that a gate can fall a single cycle before
// the next one rises while the operation list prepares the plant for the next
// read. Each entry is driven after the edge of its number: the pulse for one
// cycle, then the gate for the given number of sampling edges (none for a
// pulse alone).
typedef struct {
  int pulse_edge;
  int gate_edge;
  int gate_cycles;
} servo_sector_t;

typedef struct {
  int at_edge;
  int action;
} servo_action_t;

localparam int SERVO_PULSE_ON = 0;
localparam int SERVO_PULSE_OFF = 1;
localparam int SERVO_GATE_ON = 2;
localparam int SERVO_GATE_OFF = 3;

servo_sector_t servo_plan[$];
int servo_gate_falls;
bit servo_monitor_on;
int servo_port_fd;
bit servo_gate_q;

task automatic servo_plan_add(input int pulse_edge, input int gate_edge, input int gate_cycles);
  servo_sector_t sector;
  sector.pulse_edge = pulse_edge;
  sector.gate_edge = gate_edge;
  sector.gate_cycles = gate_cycles;
  servo_plan.push_back(sector);
endtask

task automatic servo_start();
  servo_action_t actions[$];
  foreach (servo_plan[index]) begin
    servo_action_t action;
    action.at_edge = servo_plan[index].pulse_edge;
    action.action = SERVO_PULSE_ON;
    actions.push_back(action);
    action.at_edge = servo_plan[index].pulse_edge + 1;
    action.action = SERVO_PULSE_OFF;
    actions.push_back(action);
    if (servo_plan[index].gate_cycles > 0) begin
      action.at_edge = servo_plan[index].gate_edge;
      action.action = SERVO_GATE_ON;
      actions.push_back(action);
      action.at_edge = servo_plan[index].gate_edge + servo_plan[index].gate_cycles;
      action.action = SERVO_GATE_OFF;
      actions.push_back(action);
    end
  end
  actions.sort(item) with (item.at_edge * 4 + item.action);
  servo_port_fd = $fopen({case_dir, "/servo.txt"}, "w");
  if (servo_port_fd == 0) $fatal(1, "cannot open %s/servo.txt", case_dir);
  servo_monitor_on = 1'b1;
  fork
    begin
      int edge_count;
      edge_count = 0;
      @(posedge clk_ch);
      foreach (actions[index]) begin
        while (edge_count < actions[index].at_edge) begin
          @(posedge clk_ch);
          edge_count++;
        end
        #(DRIVE_SKEW);
        case (actions[index].action)
          SERVO_PULSE_ON: servo_sector_pulse <= 1'b1;
          SERVO_PULSE_OFF: servo_sector_pulse <= 1'b0;
          SERVO_GATE_ON: read_gate <= 1'b1;
          default: begin
            read_gate <= 1'b0;
            servo_gate_falls++;
          end
        endcase
      end
    end
  join_none
endtask

// What the block samples: the cycle of every sector pulse, of the first edge
// that samples the read gate high and of the first edge that samples it low
always @(posedge clk_ch) begin
  if (servo_monitor_on) begin
    if (servo_sector_pulse === 1'b1) $fwrite(servo_port_fd, "pulse %0d\n", ch_cycle);
    if (read_gate === 1'b1 && !servo_gate_q) $fwrite(servo_port_fd, "high %0d\n", ch_cycle);
    if (read_gate !== 1'b1 && servo_gate_q) $fwrite(servo_port_fd, "low %0d\n", ch_cycle);
    $fflush(servo_port_fd);
  end
  servo_gate_q <= read_gate === 1'b1;
end

task automatic system_run_op(input int index, input write_op_t op, output bit done);
  done = 1'b0;
  case (op.code)
    // Knob a, value b
    SOP_PLANT_SET: system_plant_set(int'(op.a), int'(op.b));
    // b packets, each within c cycles
    SOP_LOG_START: system_log_start(int'(op.b), int'(op.c));
    SOP_LOG_WAIT: begin
      wait (system_log_busy == 1'b0);
      $display("kr_tb: %0d completions logged", system_log_taken);
    end
    SOP_PHASE_LOG: system_phase_log();
    // Pulse after edge a, gate after edge b for c edges, counted from the servo start
    SOP_SERVO_PLAN: servo_plan_add(int'(op.a), int'(op.b), int'(op.c));
    SOP_SERVO_START: servo_start();
    // Until b read gates of the plan have fallen
    SOP_SERVO_FALL_WAIT: wait (servo_gate_falls >= int'(op.b));
    // Address a
    SOP_REG_LOG: system_reg_log(op.a[11:0]);
    // Sector pulse, then b cycles, while a logged completion is still to come
    SOP_TRAILING: begin
      if (system_log_busy) sector_pulse_once();
      for (int cycle = 0; cycle < int'(op.b) && system_log_busy; cycle++) @(posedge clk_ch);
    end
    ROP_READ_GATE: begin
      system_timeline($sformatf("gate %0d", ch_cycle));
      read_run_op(index, op, done);
    end
    default: read_run_op(index, op, done);
  endcase
endtask

task automatic run_system_test(input string name);
  write_op_t op;
  bit done;
  if (!capture_on) $fatal(1, "system test %s needs +case_dir=DIR with the generated files", name);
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
    system_run_op(index, op, done);
  end
  if (!done) $fatal(1, "ops.hex has no end operation");

  if (system_gate_seen) begin
    for (int e = 0; e <= DECODERS; e++) begin
      system_timeline($sformatf("load %s %0d %0d",
                                (e < DECODERS) ? $sformatf("decoder%0d", e) : "bank",
                                system_engine_busy[e], system_last_busy - system_first_gate + 1));
    end
  end
  $fclose(write_events_fd);
  if (read_log_fd != 0) $fclose(read_log_fd);
  if (system_phase_fd != 0) $fclose(system_phase_fd);
  if (system_timeline_fd != 0) $fclose(system_timeline_fd);
  if (servo_port_fd != 0) begin
    servo_monitor_on = 1'b0;
    $fclose(servo_port_fd);
  end
  if (write_errors != 0 || read_errors != 0) begin
    $error("%s: %0d checks failed", name, write_errors + read_errors);
    $finish;
  end
  pass();
endtask
