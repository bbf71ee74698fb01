// Descriptor and completion queue of 16 flop entries.
// Three pointers walk the ring: allocation, next to start and oldest to
// complete. Entries that close without starting (refused, flushed, dropped by
// a host reset) are passed by the start pointer at one per cycle, and every
// WRITE among them whose data reached the formatter earns one codeword drop.
module kr_seq_queue (
    input logic clk,
    input logic rst_n,

    // allocation from the parser
    output logic                         queue_full,
    output logic [kr_pkg::CMD_TAG_W-1:0] alloc_tag,
    output logic [  kr_pkg::CMD_TAG_W:0] entry_count,
    input  logic                         alloc_valid,
    input  logic [                  3:0] alloc_opcode,
    input  logic [                 15:0] alloc_cmd_id,
    input  logic [                 47:0] alloc_lba,
    input  logic [   kr_pkg::ZONE_W-1:0] alloc_zone,
    input  logic                         alloc_capture,
    input  logic                         alloc_bad,
    input  logic                         alloc_packet_end,
    input  logic                         alloc_flush,
    input  logic [  kr_pkg::EPOCH_W-1:0] epoch,

    // seed and packet events
    input logic                         seed_valid,
    input logic [kr_pkg::CMD_TAG_W-1:0] seed_tag,
    input logic [   kr_pkg::LFSR_W-1:0] seed_value,
    input logic [kr_pkg::CMD_TAG_W-1:0] packet_tag,
    input logic                         packet_end,
    input logic                         write_verdict,
    input logic                         write_good,
    input logic                         write_refused,

    // flush marks
    input logic flush_unstarted,

    // head of the unstarted commands
    output logic                         head_valid,
    output logic [kr_pkg::CMD_TAG_W-1:0] head_tag,
    output logic [                  3:0] head_opcode,
    output logic [                 47:0] head_lba,
    output logic [   kr_pkg::LFSR_W-1:0] head_seed,
    output logic [   kr_pkg::ZONE_W-1:0] head_zone,
    output logic                         head_capture,
    output logic                         head_write_good,
    input  logic                         head_start,
    input  logic                         head_underrun,

    // finished commands
    input logic                                    write_done,
    input logic            [kr_pkg::CMD_TAG_W-1:0] write_done_tag,
    input logic                                    write_done_short,
    input logic                                    read_done,
    input kr_pkg::rd_cpl_t                         read_done_cpl,

    // oldest entry
    output logic                       retire_ready,
    output logic [                3:0] retire_opcode,
    output logic [               15:0] retire_cmd_id,
    output logic [               47:0] retire_lba,
    output logic [                3:0] retire_status,
    output logic [                1:0] retire_global_iters,
    output logic [                3:0] retire_local_iters,
    output logic [                1:0] retire_mark,
    output logic [               15:0] retire_erasures,
    output logic [ kr_pkg::RBUF_W-1:0] retire_rbuf,
    output logic                       retire_started,
    output logic [kr_pkg::EPOCH_W-1:0] retire_epoch,
    input  logic                       retire_ack,

    // codeword drops
    output logic seq_wrf_drop,
    output logic drop_quiet
);
  import kr_pkg::*;

  localparam int unsigned DEPTH = CMD_QUEUE_DEPTH;
  localparam int unsigned DROP_W = CMD_TAG_W + 2;

  typedef struct packed {
    logic [3:0]         opcode;
    logic [15:0]        cmd_id;
    logic [47:0]        lba;
    logic [ZONE_W-1:0]  zone;
    logic               capture;
    logic [EPOCH_W-1:0] epoch;
    logic [LFSR_W-1:0]  seed;
    logic [3:0]         status;
    logic [1:0]         global_iters;
    logic [3:0]         local_iters;
    logic [1:0]         mark;
    logic [15:0]        erasures;
    logic [RBUF_W-1:0]  rbuf;
  } entry_t;

  entry_t [    DEPTH-1:0] entry_q;
  logic   [    DEPTH-1:0] valid_q;
  logic   [    DEPTH-1:0] started_q;
  logic   [    DEPTH-1:0] closed_q;
  logic   [    DEPTH-1:0] done_q;
  logic   [    DEPTH-1:0] bad_q;
  logic   [    DEPTH-1:0] flush_q;
  logic   [    DEPTH-1:0] seed_ok_q;
  logic   [    DEPTH-1:0] packet_end_q;
  logic   [    DEPTH-1:0] write_good_q;

  logic   [CMD_TAG_W-1:0] alloc_ptr_q;
  logic   [CMD_TAG_W-1:0] start_ptr_q;
  logic   [CMD_TAG_W-1:0] retire_ptr_q;
  logic   [  CMD_TAG_W:0] count_q;
  logic   [  CMD_TAG_W:0] unstarted_q;

  logic                   head_exists;
  logic                   head_marked;
  logic                   walk_close;
  logic                   head_close;
  logic                   drop_on_close;
  logic                   drop_on_verdict;
  logic   [   DROP_W-1:0] drop_count_q;
  logic   [          1:0] drop_recent_q;

  // Pointers and occupancy
  assign queue_full  = (count_q == (CMD_TAG_W + 1)'(DEPTH));
  assign alloc_tag   = alloc_ptr_q;
  assign entry_count = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q <= '0;
      start_ptr_q <= '0;
      retire_ptr_q <= '0;
      count_q <= '0;
      unstarted_q <= '0;
    end else begin
      if (alloc_valid) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (head_start || head_close) begin
        start_ptr_q <= start_ptr_q + 1'b1;
      end
      if (retire_ack) begin
        retire_ptr_q <= retire_ptr_q + 1'b1;
      end
      count_q <= count_q + (CMD_TAG_W + 1)'(alloc_valid) - (CMD_TAG_W + 1)'(retire_ack);
      unstarted_q <= unstarted_q + (CMD_TAG_W + 1)'(alloc_valid) -
          (CMD_TAG_W + 1)'(head_start || head_close);
    end
  end

  // Head of the unstarted commands
  // The pointers alone cannot tell a full queue of unstarted commands from an
  // empty one, so the unstarted entries are counted
  assign head_exists = (unstarted_q != '0);
  assign head_marked = bad_q[start_ptr_q] || flush_q[start_ptr_q];
  assign head_valid = head_exists && !head_marked && seed_ok_q[start_ptr_q];
  assign head_tag = start_ptr_q;
  assign head_opcode = entry_q[start_ptr_q].opcode;
  assign head_lba = entry_q[start_ptr_q].lba;
  assign head_seed = entry_q[start_ptr_q].seed;
  assign head_zone = entry_q[start_ptr_q].zone;
  assign head_capture = entry_q[start_ptr_q].capture;
  assign head_write_good = write_good_q[start_ptr_q];

  // A marked head closes without starting; an underrun closes it too.
  assign walk_close = head_exists && head_marked;
  assign head_close = walk_close || head_underrun;

  // Entry flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      started_q <= '0;
      closed_q <= '0;
      done_q <= '0;
      bad_q <= '0;
      flush_q <= '0;
      seed_ok_q <= '0;
      packet_end_q <= '0;
      write_good_q <= '0;
    end else begin
      if (flush_unstarted) begin
        flush_q <= flush_q | (valid_q & ~started_q & ~closed_q);
      end
      if (head_start) begin
        started_q[start_ptr_q] <= 1'b1;
      end
      if (head_close) begin
        closed_q[start_ptr_q] <= 1'b1;
      end
      if (seed_valid) begin
        seed_ok_q[seed_tag] <= 1'b1;
      end
      if (packet_end) begin
        packet_end_q[packet_tag] <= 1'b1;
      end
      if (write_verdict && write_good) begin
        write_good_q[packet_tag] <= 1'b1;
      end
      if (write_refused) begin
        bad_q[packet_tag] <= 1'b1;
      end
      if (write_done) begin
        done_q[write_done_tag] <= 1'b1;
      end
      if (read_done) begin
        done_q[read_done_cpl.tag] <= 1'b1;
      end
      if (retire_ack) begin
        valid_q[retire_ptr_q] <= 1'b0;
      end
      if (alloc_valid) begin
        valid_q[alloc_ptr_q] <= 1'b1;
        started_q[alloc_ptr_q] <= 1'b0;
        closed_q[alloc_ptr_q] <= 1'b0;
        done_q[alloc_ptr_q] <= 1'b0;
        bad_q[alloc_ptr_q] <= alloc_bad;
        flush_q[alloc_ptr_q] <= alloc_flush;
        seed_ok_q[alloc_ptr_q] <= 1'b0;
        packet_end_q[alloc_ptr_q] <= alloc_packet_end;
        write_good_q[alloc_ptr_q] <= 1'b0;
      end
    end
  end

  // Entry fields
  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      entry_q[alloc_ptr_q].opcode <= alloc_opcode;
      entry_q[alloc_ptr_q].cmd_id <= alloc_cmd_id;
      entry_q[alloc_ptr_q].lba <= alloc_lba;
      entry_q[alloc_ptr_q].zone <= alloc_zone;
      entry_q[alloc_ptr_q].capture <= alloc_capture;
      entry_q[alloc_ptr_q].epoch <= epoch;
    end
    if (seed_valid) begin
      entry_q[seed_tag].seed <= seed_value;
    end
    if (head_close) begin
      entry_q[start_ptr_q].status <= head_underrun ? ST_WRITE_UNDERRUN : ST_FLUSHED;
    end
    if (write_done) begin
      entry_q[write_done_tag].status <= write_done_short ? ST_WRITE_SHORT : ST_OK;
    end
    if (read_done) begin
      entry_q[read_done_cpl.tag].status <= read_done_cpl.status;
      entry_q[read_done_cpl.tag].global_iters <= read_done_cpl.global_iters;
      entry_q[read_done_cpl.tag].local_iters <= read_done_cpl.local_iters;
      entry_q[read_done_cpl.tag].mark <= read_done_cpl.mark;
      entry_q[read_done_cpl.tag].erasures <= read_done_cpl.erasures;
      entry_q[read_done_cpl.tag].rbuf <= read_done_cpl.rbuf;
    end
  end

  // Oldest entry
  assign retire_ready = valid_q[retire_ptr_q] && packet_end_q[retire_ptr_q] &&
      seed_ok_q[retire_ptr_q] &&
      (closed_q[retire_ptr_q] || (started_q[retire_ptr_q] && done_q[retire_ptr_q]));
  assign retire_opcode = entry_q[retire_ptr_q].opcode;
  assign retire_cmd_id = entry_q[retire_ptr_q].cmd_id;
  assign retire_lba = entry_q[retire_ptr_q].lba;
  assign retire_status = bad_q[retire_ptr_q] ? ST_BAD_COMMAND : entry_q[retire_ptr_q].status;
  assign retire_global_iters = entry_q[retire_ptr_q].global_iters;
  assign retire_local_iters = entry_q[retire_ptr_q].local_iters;
  assign retire_mark = entry_q[retire_ptr_q].mark;
  assign retire_erasures = entry_q[retire_ptr_q].erasures;
  assign retire_rbuf = entry_q[retire_ptr_q].rbuf;
  assign retire_started = started_q[retire_ptr_q];
  assign retire_epoch = entry_q[retire_ptr_q].epoch;

  // Codeword drops. A WRITE that closes without starting owes one drop once
  // its data has reached the formatter in full, whichever comes last.
  assign drop_on_close = head_close && write_good_q[start_ptr_q];
  assign drop_on_verdict = write_verdict && write_good &&
      (closed_q[packet_tag] || (head_close && (start_ptr_q == packet_tag)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_count_q  <= '0;
      seq_wrf_drop  <= 1'b0;
      drop_recent_q <= '0;
    end else begin
      drop_count_q <= drop_count_q + DROP_W'(drop_on_close) + DROP_W'(drop_on_verdict) -
          DROP_W'(drop_count_q != '0);
      seq_wrf_drop <= (drop_count_q != '0);
      drop_recent_q <= {drop_recent_q[0], seq_wrf_drop};
    end
  end

  // The formatter updates its codeword ready flag a cycle or two after a drop,
  // so a write start waits until no drop is owed or was sent recently.
  assign drop_quiet = (drop_count_q == '0) && !seq_wrf_drop && (drop_recent_q == '0);

endmodule
