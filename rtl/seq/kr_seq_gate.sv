// Servo gate handshakes, queue halt and sector starts.
// Gates and the sector pulse are sampled into flops, and the cycle after the
// sampling edge decides against the head of the unstarted commands, so a start
// pulse leaves its flop one edge after the gate was first seen. A gate that
// cannot start the head raises its error bit and halts the queue.
module kr_seq_gate (
    input logic clk,
    input logic rst_n,

    // servo
    input logic read_gate,
    input logic write_gate,
    input logic sector_pulse,

    // halt control
    input  logic restart,
    input  logic refuse_event,
    output logic halted,
    output logic alloc_flush,
    output logic flush_unstarted,

    // head of the unstarted commands
    input  logic                         head_valid,
    input  logic [kr_pkg::CMD_TAG_W-1:0] head_tag,
    input  logic [                  3:0] head_opcode,
    input  logic [                 47:0] head_lba,
    input  logic [   kr_pkg::LFSR_W-1:0] head_seed,
    input  logic [   kr_pkg::ZONE_W-1:0] head_zone,
    input  logic                         head_capture,
    input  logic                         head_write_good,
    output logic                         head_start,
    output logic                         head_underrun,

    // profiles
    input kr_pkg::profile_t [kr_pkg::ZONES-1:0] profiles,

    // write formatter
    input  logic                                                      wrf_seq_cw_ready,
    input  logic                                                      drop_quiet,
    output logic                                                      seq_wrf_start,
    output logic [kr_pkg::PRECOMP_ENTRIES-1:0][kr_pkg::PRECOMP_W-1:0] seq_wrf_precomp,
    input  logic                                                      wrf_seq_done,
    input  logic                                                      wrf_seq_done_short,
    input  logic                                                      wrf_seq_busy,
    output logic                                                      write_done,
    output logic [      kr_pkg::CMD_TAG_W-1:0]                        write_done_tag,
    output logic                                                      write_done_short,
    output logic                                                      writing,

    // receive path
    input  logic                                  sched_seq_admit,
    input  logic             [kr_pkg::SLOT_W-1:0] sched_seq_slot,
    output logic                                  seq_rx_start,
    output kr_pkg::rx_cmd_t                       seq_rx_cmd,
    output kr_pkg::profile_t                      seq_rx_profile,
    input  logic                                  rx_seq_busy,
    input  logic                                  rx_seq_replay_busy,

    // events
    output logic                        sector_seen,
    output logic [                 1:0] gates_ignored,
    output logic [kr_pkg::ERR_BITS-1:0] error_set
);
  import kr_pkg::*;

  logic read_gate_q;
  logic read_gate_prev_q;
  logic write_gate_q;
  logic write_gate_prev_q;
  logic sector_q;
  logic read_rise;
  logic write_rise;

  logic halted_q;
  logic halt_now;
  logic writing_q;
  logic [CMD_TAG_W-1:0] write_tag_q;

  logic start_write;
  logic start_read;
  logic start_replay;
  logic head_read;
  logic head_write;
  logic head_replay;
  logic write_can_start;
  logic replay_busy;
  logic receiver_busy;
  logic slot_admit;

  // Gate and pulse sampling
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_gate_q <= 1'b0;
      read_gate_prev_q <= 1'b0;
      write_gate_q <= 1'b0;
      write_gate_prev_q <= 1'b0;
      sector_q <= 1'b0;
    end else begin
      read_gate_q <= read_gate;
      read_gate_prev_q <= read_gate_q;
      write_gate_q <= write_gate;
      write_gate_prev_q <= write_gate_q;
      sector_q <= sector_pulse;
    end
  end

  assign read_rise = read_gate_q && !read_gate_prev_q;
  assign write_rise = write_gate_q && !write_gate_prev_q;
  assign sector_seen = sector_q;

  // Head classification
  assign head_read = head_valid && (head_opcode == OP_READ);
  assign head_write = head_valid && (head_opcode == OP_WRITE);
  assign head_replay = head_valid && (head_opcode == OP_REDECODE);
  assign write_can_start = wrf_seq_cw_ready && drop_quiet && head_write_good && !writing_q &&
      !wrf_seq_busy;

  // Replay tail. A read gate that rises with the last replayed word or in
  // the cycle after it is still taken as a conflict, so that a READ's first
  // word never follows a replayed word without an empty cycle between them.
  logic [1:0] replay_tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_tail_q <= '0;
    end else begin
      replay_tail_q <= {replay_tail_q[0], rx_seq_replay_busy};
    end
  end

  // Receive state seen by the gate. The receiver and the scheduler take our
  // start pulse one edge after it leaves its flop, so their busy and admit
  // flags lag a start by one cycle, and the pulse itself stands in for them.
  assign replay_busy = rx_seq_replay_busy || (seq_rx_start && seq_rx_cmd.replay) ||
      (replay_tail_q != '0);
  assign receiver_busy = rx_seq_busy || seq_rx_start;
  assign slot_admit = sched_seq_admit && !seq_rx_start;

  // Gate decision
  always_comb begin
    start_write = 1'b0;
    start_read = 1'b0;
    start_replay = 1'b0;
    head_underrun = 1'b0;
    halt_now = 1'b0;
    gates_ignored = 2'd0;
    error_set = '0;
    if (halted_q) begin
      gates_ignored = 2'(read_rise) + 2'(write_rise);
    end else if (read_rise && write_rise) begin
      gates_ignored = 2'd2;
      error_set[ERR_GATE_CONFLICT] = 1'b1;
      halt_now = 1'b1;
    end else if (write_rise) begin
      if (head_write) begin
        if (write_can_start) begin
          start_write = 1'b1;
        end else begin
          head_underrun = 1'b1;
          error_set[ERR_WRITE_UNDERRUN] = 1'b1;
        end
      end else begin
        gates_ignored = 2'd1;
        halt_now = 1'b1;
        if (head_read) begin
          error_set[ERR_GATE_TYPE] = 1'b1;
        end else begin
          error_set[ERR_GATE_EMPTY] = 1'b1;
        end
      end
    end else if (read_rise) begin
      if (head_read && !replay_busy && slot_admit) begin
        start_read = 1'b1;
      end else begin
        gates_ignored = 2'd1;
        halt_now = 1'b1;
        if (replay_busy) begin
          error_set[ERR_GATE_CONFLICT] = 1'b1;
        end else if (head_write) begin
          error_set[ERR_GATE_TYPE] = 1'b1;
        end else if (!head_read) begin
          error_set[ERR_GATE_EMPTY] = 1'b1;
        end else begin
          error_set[ERR_OVERFLOW] = 1'b1;
        end
      end
    end else if (sector_q && head_replay && !receiver_busy && !replay_busy && slot_admit) begin
      start_replay = 1'b1;
    end

    if (refuse_event) begin
      error_set[ERR_BAD_COMMAND] = 1'b1;
    end
    if (!halted_q && (halt_now || refuse_event)) begin
      error_set[ERR_HALTED] = 1'b1;
    end
    if (wrf_seq_done && wrf_seq_done_short) begin
      error_set[ERR_WRITE_SHORT] = 1'b1;
    end
  end

  assign head_start = start_write || start_read || start_replay;

  // Halt. A restart ends only a halt already in place, and a gate in the same
  // cycle is still judged as halted.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_q <= 1'b0;
    end else begin
      halted_q <= (halted_q && !restart) || halt_now || refuse_event;
    end
  end

  assign halted = halted_q;
  assign alloc_flush = (halted_q && !restart) || halt_now;
  assign flush_unstarted = halt_now;

  // Write start and the write-active precompensation copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_wrf_start <= 1'b0;
      writing_q <= 1'b0;
      write_tag_q <= '0;
    end else begin
      seq_wrf_start <= start_write;
      if (start_write) begin
        writing_q   <= 1'b1;
        write_tag_q <= head_tag;
      end else if (wrf_seq_done) begin
        writing_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_wrf_precomp <= '0;
    end else if (start_write) begin
      seq_wrf_precomp <= profiles[head_zone].precomp;
    end
  end

  assign write_done = wrf_seq_done && writing_q;
  assign write_done_tag = write_tag_q;
  assign write_done_short = wrf_seq_done_short;
  assign writing = writing_q;

  // Read and replay start with the read-active profile copy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_rx_start <= 1'b0;
      seq_rx_cmd <= '0;
      seq_rx_profile <= '0;
    end else begin
      seq_rx_start <= start_read || start_replay;
      if (start_read || start_replay) begin
        seq_rx_cmd.tag <= head_tag;
        seq_rx_cmd.slot <= sched_seq_slot;
        seq_rx_cmd.zone <= head_zone;
        seq_rx_cmd.lba <= head_lba;
        seq_rx_cmd.seed <= head_seed;
        seq_rx_cmd.capture <= head_capture;
        seq_rx_cmd.replay <= start_replay;
        seq_rx_profile <= profiles[head_zone];
      end
    end
  end

endmodule
