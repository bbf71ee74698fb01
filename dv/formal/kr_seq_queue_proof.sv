// Proof harness for the descriptor and completion queue
// One descriptor, picked freely at its allocation, is followed to its
// retirement. It alone carries bit 0 of its command ID set, and we count the
// entries ahead of it. A retirement must carry that bit exactly when the count
// has reached zero. Because the pick is free and the queue never looks at the
// fields it stores, retirement order equals allocation order with none lost or
// duplicated.
module kr_seq_queue_proof (
    input logic clk,
    input logic rst_n,

    input logic                                    alloc_valid,
    input logic            [                  3:0] alloc_opcode,
    input logic            [                 15:0] alloc_cmd_id,
    input logic            [                 47:0] alloc_lba,
    input logic            [   kr_pkg::ZONE_W-1:0] alloc_zone,
    input logic                                    alloc_capture,
    input logic                                    alloc_bad,
    input logic                                    alloc_packet_end,
    input logic                                    alloc_flush,
    input logic            [  kr_pkg::EPOCH_W-1:0] epoch,
    input logic                                    seed_valid,
    input logic            [kr_pkg::CMD_TAG_W-1:0] seed_tag,
    input logic            [   kr_pkg::LFSR_W-1:0] seed_value,
    input logic            [kr_pkg::CMD_TAG_W-1:0] packet_tag,
    input logic                                    packet_end,
    input logic                                    write_verdict,
    input logic                                    write_good,
    input logic                                    write_refused,
    input logic                                    flush_unstarted,
    input logic                                    head_start,
    input logic                                    head_underrun,
    input logic                                    write_done,
    input logic            [kr_pkg::CMD_TAG_W-1:0] write_done_tag,
    input logic                                    write_done_short,
    input logic                                    read_done,
    input kr_pkg::rd_cpl_t                         read_done_cpl,
    input logic                                    retire_ack,
    input logic                                    track_pick
);
  import kr_pkg::*;

  localparam int unsigned DEPTH = CMD_QUEUE_DEPTH;
  localparam int unsigned COUNT_W = CMD_TAG_W + 1;

  logic                 queue_full;
  logic [CMD_TAG_W-1:0] alloc_tag;
  logic [  COUNT_W-1:0] entry_count;
  logic                 head_valid;
  logic [CMD_TAG_W-1:0] head_tag;
  logic [          3:0] head_opcode;
  logic [         47:0] head_lba;
  logic [   LFSR_W-1:0] head_seed;
  logic [   ZONE_W-1:0] head_zone;
  logic                 head_capture;
  logic                 head_write_good;
  logic                 retire_ready;
  logic [          3:0] retire_opcode;
  logic [         15:0] retire_cmd_id;
  logic [         47:0] retire_lba;
  logic [          3:0] retire_status;
  logic [          1:0] retire_global_iters;
  logic [          3:0] retire_local_iters;
  logic [          1:0] retire_mark;
  logic [         15:0] retire_erasures;
  logic [   RBUF_W-1:0] retire_rbuf;
  logic                 retire_started;
  logic [  EPOCH_W-1:0] retire_epoch;
  logic                 seq_wrf_drop;
  logic                 drop_quiet;

  kr_seq_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .queue_full(queue_full),
      .alloc_tag(alloc_tag),
      .entry_count(entry_count),
      .alloc_valid(alloc_valid),
      .alloc_opcode(alloc_opcode),
      .alloc_cmd_id(alloc_cmd_id),
      .alloc_lba(alloc_lba),
      .alloc_zone(alloc_zone),
      .alloc_capture(alloc_capture),
      .alloc_bad(alloc_bad),
      .alloc_packet_end(alloc_packet_end),
      .alloc_flush(alloc_flush),
      .epoch(epoch),
      .seed_valid(seed_valid),
      .seed_tag(seed_tag),
      .seed_value(seed_value),
      .packet_tag(packet_tag),
      .packet_end(packet_end),
      .write_verdict(write_verdict),
      .write_good(write_good),
      .write_refused(write_refused),
      .flush_unstarted(flush_unstarted),
      .head_valid(head_valid),
      .head_tag(head_tag),
      .head_opcode(head_opcode),
      .head_lba(head_lba),
      .head_seed(head_seed),
      .head_zone(head_zone),
      .head_capture(head_capture),
      .head_write_good(head_write_good),
      .head_start(head_start),
      .head_underrun(head_underrun),
      .write_done(write_done),
      .write_done_tag(write_done_tag),
      .write_done_short(write_done_short),
      .read_done(read_done),
      .read_done_cpl(read_done_cpl),
      .retire_ready(retire_ready),
      .retire_opcode(retire_opcode),
      .retire_cmd_id(retire_cmd_id),
      .retire_lba(retire_lba),
      .retire_status(retire_status),
      .retire_global_iters(retire_global_iters),
      .retire_local_iters(retire_local_iters),
      .retire_mark(retire_mark),
      .retire_erasures(retire_erasures),
      .retire_rbuf(retire_rbuf),
      .retire_started(retire_started),
      .retire_epoch(retire_epoch),
      .retire_ack(retire_ack),
      .seq_wrf_drop(seq_wrf_drop),
      .drop_quiet(drop_quiet)
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
  end

  // Sequencer side of the contract. Completions, seeds, packet ends and flush
  // marks stay free, so a stray one can only make an entry retire early.
  always_comb begin
    if (queue_full) begin
      assume (!alloc_valid);
    end
    if (!retire_ready) begin
      assume (!retire_ack);
    end
    if (!head_valid) begin
      assume (!head_start);
      assume (!head_underrun);
    end
    assume (!(head_start && head_underrun));
  end

  // Followed descriptor
  logic               tracking_q;
  logic               retired_q;
  logic [COUNT_W-1:0] ahead_q;
  logic               tracked_leaves;
  logic               picked;

  assign picked = !tracking_q && !retired_q && alloc_valid && track_pick;

  assign tracked_leaves = tracking_q && retire_ack && (ahead_q == '0);

  always_comb begin
    assume (alloc_cmd_id == 16'(picked));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
      retired_q <= 1'b0;
      ahead_q <= '0;
    end else begin
      if (picked) begin
        tracking_q <= 1'b1;
        ahead_q <= entry_count - COUNT_W'(retire_ack);
      end
      if (tracked_leaves) begin
        tracking_q <= 1'b0;
        retired_q  <= 1'b1;
      end else if (tracking_q && retire_ack) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Queue invariants that make the proof inductive. The entries from the
  // retirement pointer up to the allocation pointer are valid, and only the
  // followed one has its marker set.
  logic [CMD_TAG_W-1:0] tracked_slot;

  assign tracked_slot = u_queue.retire_ptr_q + CMD_TAG_W'(ahead_q);

  always_comb begin
    if (rst_n) begin
      assert (CMD_TAG_W'(u_queue.alloc_ptr_q - u_queue.retire_ptr_q) == CMD_TAG_W'(entry_count));
      for (int i = 0; i < DEPTH; i++) begin
        assert (u_queue.valid_q[i] ==
                (CMD_TAG_W'(CMD_TAG_W'(i) - u_queue.retire_ptr_q) < entry_count));
        if (u_queue.valid_q[i]) begin
          assert (u_queue.entry_q[i].cmd_id[0] == (tracking_q && (CMD_TAG_W'(i) == tracked_slot)));
        end
      end
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (entry_count <= COUNT_W'(DEPTH));
      if (tracking_q) begin
        assert (ahead_q < entry_count);
      end
      if (retire_ack) begin
        assert (retire_cmd_id[0] == tracked_leaves);
      end
    end
  end

endmodule
