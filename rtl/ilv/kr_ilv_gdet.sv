// Global pass: streams a slot's samples with the slot's LLRs as a-priori input
// to the global bank, and writes the bank's new channel LLRs back into the
// slot. The a-priori LLRs come out of the reverse transposer and the new LLRs
// go through a forward transposer. Two passes can be in flight: the input side
// takes the next pass once the last one has issued its final beat, while the
// output side and the forward transposer still finish the last one, so the
// bank sees the records back to back. Passes take the two contexts in turn.
// After an abort a pass stops touching its slot but still feeds and drains
// the bank to the end of the sector, because the bank counts beats from reset.
module kr_ilv_gdet
  import kr_pkg::*;
  import kr_ilv_pkg::*;
#(
    parameter int unsigned LLR_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic cycle_phase,

    // control
    input  logic                     start,
    input  logic [GLOBAL_PASSES-1:0] abort,
    input  logic [     STREAM_W-1:0] data_start,
    output logic                     ready,
    output logic [GLOBAL_PASS_W-1:0] start_pass,
    output logic [GLOBAL_PASSES-1:0] owns_slot,
    output logic [GLOBAL_PASSES-1:0] done,
    output logic [GLOBAL_PASS_W-1:0] read_pass,
    output logic [GLOBAL_PASS_W-1:0] write_pass,

    // slot samples, data one cycle after the request
    output logic                               sample_req,
    output logic [SAMPLE_WORD_W-1:0]           sample_word,
    input  logic [ GLOBAL_LANES-1:0][EQ_W-1:0] sample_data,
    input  logic [ GLOBAL_LANES-1:0]           sample_erasure,

    // slot LLR words
    output logic                                 word_read_req,
    output logic [        CIRC_W-1:0]            word_read_circ,
    output logic [       BLOCK_W-1:0]            word_read_block,
    input  logic [LLR_WORD_LANES-1:0][LLR_W-1:0] word_read_data,
    output logic                                 word_write_valid,
    output logic [        CIRC_W-1:0]            word_write_circ,
    output logic [       BLOCK_W-1:0]            word_write_block,
    output logic [LLR_WORD_LANES-1:0][LLR_W-1:0] word_write_llr,

    // global bank
    output logic                               ilv_gdet_valid,
    input  logic                               ilv_gdet_ready,
    output logic                               ilv_gdet_start,
    output logic [GLOBAL_LANES-1:0][ EQ_W-1:0] ilv_gdet_sample,
    output logic [GLOBAL_LANES-1:0]            ilv_gdet_erasure,
    output logic [GLOBAL_LANES-1:0][LLR_W-1:0] ilv_gdet_apriori,
    input  logic                               gdet_ilv_valid,
    output logic                               gdet_ilv_ready,
    input  logic [GLOBAL_LANES-1:0][LLR_W-1:0] gdet_ilv_llr
);

  localparam int unsigned MEDIA_LANES = GLOBAL_LANES;
  // Lanes of the last beat that lie past the record
  localparam int unsigned PAD_FIRST = LANES * (SAMPLE_WORDS - GLOBAL_WORDS * (GLOBAL_BEATS - 1));
  localparam int unsigned ASSEMBLY_STAGES = TRANSPOSE_LATENCY;
  // A beat holds its entry from the issue until it is popped, so the queue
  // needs two entries more than the assembly stages to pass a beat per cycle
  localparam int unsigned FIFO_DEPTH = ASSEMBLY_STAGES + 2;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam logic signed [LLR_W-1:0] LMAX = LLR_W'((1 << (LLR_W - 1)) - 1);

  typedef struct packed {
    logic                                     first;
    logic [MEDIA_LANES-1:0][EQ_W-1:0] sample;
    logic [MEDIA_LANES-1:0]                   erasure;
    logic [MEDIA_LANES-1:0][LLR_W-1:0]        apriori;
  } beat_t;

  // Pass contexts
  logic [GLOBAL_PASS_W-1:0] start_pass_q;
  logic [GLOBAL_PASS_W-1:0] in_pass_q;
  logic [GLOBAL_PASS_W-1:0] out_pass_q;
  logic [GLOBAL_PASS_W-1:0] out_next_q;
  logic [GLOBAL_PASS_W-1:0] write_pass_q;
  logic [GLOBAL_PASSES-1:0] open_q;
  logic [GLOBAL_PASSES-1:0] aborted_q;
  logic [GLOBAL_PASSES-1:0] out_pending_q;
  logic [GLOBAL_PASSES-1:0] out_end_q;
  logic [GLOBAL_PASSES-1:0] fwd_end_q;
  logic [GLOBAL_PASSES-1:0][STREAM_W-1:0] data_start_q;
  logic issue_active_q;
  logic drain_active_q;
  logic in_aborted;
  logic write_aborted;
  logic out_restart;

  assign in_aborted = aborted_q[in_pass_q];
  assign write_aborted = aborted_q[write_pass_q];

  // Input side position
  logic [SAMPLE_WORD_W-1:0] in_word;
  logic in_first;
  logic in_last;
  logic [GROUP_W-1:0] in_group;
  logic signed [LOCAL_W-1:0] in_local;
  logic [MEDIA_LANES-1:0] in_data_mask;
  logic [MEDIA_LANES-1:0] in_mark_mask;
  logic [MEDIA_LANES-1:0] in_mark_bit;
  logic in_straddle;
  logic in_group_end;
  logic issue;
  logic rev_ready;
  logic [MEDIA_LANES-1:0][LLR_W-1:0] rev_llr;
  logic [FIFO_COUNT_W-1:0] fifo_count_q;
  logic [ASSEMBLY_STAGES-1:0] assembly_valid_q;
  logic [FIFO_COUNT_W-1:0] assembly_count;
  logic fifo_push;

  // Beats in assembly hold their FIFO entries from the issue
  always_comb begin
    assembly_count = '0;
    for (int stage = 0; stage < int'(ASSEMBLY_STAGES); stage++) begin
      assembly_count += FIFO_COUNT_W'(assembly_valid_q[stage]);
    end
  end

  assign issue = issue_active_q && ((fifo_count_q + assembly_count) < FIFO_COUNT_W'(FIFO_DEPTH)) &&
      (in_aborted || (in_data_mask == '0) || rev_ready);

  kr_ilv_media_map u_in_map (
      .clk        (clk),
      .rst_n      (rst_n),
      .restart    (start),
      .data_start (data_start),
      .advance    (issue),
      .word       (in_word),
      .beat_first (in_first),
      .beat_last  (in_last),
      .group      (in_group),
      .local_index(in_local),
      .data_mask  (in_data_mask),
      .mark_mask  (in_mark_mask),
      .mark_bit   (in_mark_bit),
      .straddle   (in_straddle),
      .group_end  (in_group_end)
  );

  // Reverse transposer, slot reads of circulant 0 in even cycles
  logic rev_fill_done_unused;

  kr_ilv_rev #(
      .LLR_W      (LLR_W),
      .FIRST_PHASE(1'b0)
  ) u_rev (
      .clk            (clk),
      .rst_n          (rst_n),
      .cycle_phase    (cycle_phase),
      .restart        (start),
      .fill_done      (rev_fill_done_unused),
      .word_req       (word_read_req),
      .word_circ      (word_read_circ),
      .word_block     (word_read_block),
      .word_data      (word_read_data),
      .media_valid    (issue && !in_aborted && (in_data_mask != '0)),
      .media_ready    (rev_ready),
      .media_group    (in_group),
      .media_local    (in_local),
      .media_mask     (in_data_mask),
      .media_straddle (in_straddle),
      .media_group_end(in_group_end),
      .media_llr      (rev_llr)
  );

  assign sample_req  = issue && !in_aborted;
  assign sample_word = in_word;

  // Beat assembly. The samples come one cycle after the issue and the
  // a-priori LLRs TRANSPOSE_LATENCY cycles after it, so the lane flags and the
  // samples wait beside them.
  typedef struct packed {
    logic                   first;
    logic                   last;
    logic                   aborted;
    logic [MEDIA_LANES-1:0] data_mask;
    logic [MEDIA_LANES-1:0] mark_mask;
    logic [MEDIA_LANES-1:0] mark_bit;
  } lanes_t;

  typedef struct packed {
    logic [MEDIA_LANES-1:0][EQ_W-1:0] sample;
    logic [MEDIA_LANES-1:0]                   erasure;
  } samples_t;

  lanes_t [ASSEMBLY_STAGES-1:0] lanes_q;
  samples_t [ASSEMBLY_STAGES-1:1] samples_q;
  lanes_t push_lanes;
  samples_t push_samples;
  beat_t push_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assembly_valid_q <= '0;
    end else begin
      assembly_valid_q <= {assembly_valid_q[ASSEMBLY_STAGES-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      lanes_q[0] <= '{
          first: in_first,
          last: in_last,
          aborted: in_aborted,
          data_mask: in_data_mask,
          mark_mask: in_mark_mask,
          mark_bit: in_mark_bit
      };
    end
    if (assembly_valid_q[0]) begin
      samples_q[1] <= '{sample : sample_data, erasure: sample_erasure};
    end
    for (int stage = 1; stage < int'(ASSEMBLY_STAGES); stage++) begin
      if (assembly_valid_q[stage-1]) begin
        lanes_q[stage] <= lanes_q[stage-1];
      end
    end
    for (int stage = 2; stage < int'(ASSEMBLY_STAGES); stage++) begin
      if (assembly_valid_q[stage-1]) begin
        samples_q[stage] <= samples_q[stage-1];
      end
    end
  end

  assign push_lanes = lanes_q[ASSEMBLY_STAGES-1];
  assign push_samples = samples_q[ASSEMBLY_STAGES-1];
  assign fifo_push = assembly_valid_q[ASSEMBLY_STAGES-1];

  always_comb begin
    push_beat.first = push_lanes.first;
    for (int i = 0; i < MEDIA_LANES; i++) begin
      if (push_lanes.aborted || (push_lanes.last && (i >= PAD_FIRST))) begin
        push_beat.sample[i]  = '0;
        push_beat.erasure[i] = 1'b1;
      end else begin
        push_beat.sample[i]  = push_samples.sample[i];
        push_beat.erasure[i] = push_samples.erasure[i];
      end
      if (push_lanes.aborted) begin
        push_beat.apriori[i] = '0;
      end else if (push_lanes.data_mask[i]) begin
        push_beat.apriori[i] = rev_llr[i];
      end else if (push_lanes.mark_mask[i]) begin
        push_beat.apriori[i] = push_lanes.mark_bit[i] ? -LMAX : LMAX;
      end else begin
        push_beat.apriori[i] = '0;
      end
    end
  end

  // Output queue
  beat_t fifo_q[FIFO_DEPTH];
  logic [FIFO_PTR_W-1:0] fifo_head_q;
  logic [FIFO_PTR_W-1:0] fifo_tail_q;
  logic fifo_pop;

  assign fifo_pop = ilv_gdet_valid && ilv_gdet_ready;
  assign ilv_gdet_valid = (fifo_count_q != '0);
  assign ilv_gdet_start = fifo_q[fifo_head_q].first;
  assign ilv_gdet_sample = fifo_q[fifo_head_q].sample;
  assign ilv_gdet_erasure = fifo_q[fifo_head_q].erasure;
  assign ilv_gdet_apriori = fifo_q[fifo_head_q].apriori;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q <= '0;
      fifo_head_q  <= '0;
      fifo_tail_q  <= '0;
    end else begin
      fifo_count_q <= fifo_count_q + FIFO_COUNT_W'(fifo_push) - FIFO_COUNT_W'(fifo_pop);
      if (fifo_push) begin
        fifo_tail_q <= (fifo_tail_q == FIFO_PTR_W'(FIFO_DEPTH - 1)) ? '0 : fifo_tail_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_head_q <= (fifo_head_q == FIFO_PTR_W'(FIFO_DEPTH - 1)) ? '0 : fifo_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_q[fifo_tail_q] <= push_beat;
    end
  end

  // Output side position
  logic [SAMPLE_WORD_W-1:0] out_word_unused;
  logic out_first_unused;
  logic out_last;
  logic [GROUP_W-1:0] out_group;
  logic signed [LOCAL_W-1:0] out_local;
  logic [MEDIA_LANES-1:0] out_data_mask;
  logic [MEDIA_LANES-1:0] out_mark_mask_unused;
  logic [MEDIA_LANES-1:0] out_mark_bit_unused;
  logic out_straddle;
  logic out_group_end;
  logic out_take;
  logic fwd_ready;
  logic fwd_word_valid;
  logic fwd_word_last;
  logic fwd_idle_unused;

  assign gdet_ilv_ready = drain_active_q && ((out_data_mask == '0) || fwd_ready);
  assign out_take = gdet_ilv_valid && gdet_ilv_ready;

  kr_ilv_media_map u_out_map (
      .clk        (clk),
      .rst_n      (rst_n),
      .restart    (out_restart),
      .data_start (data_start_q[out_next_q]),
      .advance    (out_take),
      .word       (out_word_unused),
      .beat_first (out_first_unused),
      .beat_last  (out_last),
      .group      (out_group),
      .local_index(out_local),
      .data_mask  (out_data_mask),
      .mark_mask  (out_mark_mask_unused),
      .mark_bit   (out_mark_bit_unused),
      .straddle   (out_straddle),
      .group_end  (out_group_end)
  );

  // Forward transposer. Its slot writes follow the drain by a fixed four
  // cycles, so circulant 0 is drained in odd cycles to be written in odd
  // cycles, away from the reverse fill's reads.
  kr_ilv_fwd #(
      .LLR_W      (LLR_W),
      .MEDIA_LANES(MEDIA_LANES),
      .LOCKED     (1'b1),
      .FIRST_PHASE(1'b1)
  ) u_fwd (
      .clk        (clk),
      .rst_n      (rst_n),
      .cycle_phase(cycle_phase),
      .in_valid   (gdet_ilv_valid && drain_active_q && (out_data_mask != '0)),
      .in_ready   (fwd_ready),
      .in_group   (out_group),
      .in_local   (out_local),
      .in_mask    (out_data_mask),
      .in_straddle(out_straddle),
      .in_complete(out_group_end),
      .in_llr     (gdet_ilv_llr),
      .in_erase_s1('0),
      .word_valid (fwd_word_valid),
      .word_circ  (word_write_circ),
      .word_block (word_write_block),
      .word_last  (fwd_word_last),
      .word_llr   (word_write_llr),
      .idle       (fwd_idle_unused)
  );

  assign word_write_valid = fwd_word_valid && !write_aborted;

  // Input side. A start takes the next context and the input side at once.
  assign ready = !issue_active_q && !open_q[start_pass_q];
  assign start_pass = start_pass_q;
  assign read_pass = in_pass_q;
  assign write_pass = write_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q <= 1'b0;
      start_pass_q   <= '0;
      in_pass_q      <= '0;
    end else if (start) begin
      issue_active_q <= 1'b1;
      start_pass_q   <= start_pass_q + 1'b1;
      in_pass_q      <= start_pass_q;
    end else if (issue && in_last) begin
      issue_active_q <= 1'b0;
    end
  end

  // Output side. It takes the next context once the last one's final beat
  // is drained. The forward transposer runs on across passes, and its words
  // belong to the older pass until that pass's last word.
  logic out_finish;
  logic fwd_finish;

  assign out_restart = !drain_active_q && out_pending_q[out_next_q];
  assign out_finish  = out_take && out_last;
  assign fwd_finish  = fwd_word_valid && fwd_word_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_active_q <= 1'b0;
      out_pass_q     <= '0;
      out_next_q     <= '0;
      write_pass_q   <= '0;
    end else begin
      if (out_restart) begin
        drain_active_q <= 1'b1;
        out_pass_q     <= out_next_q;
        out_next_q     <= out_next_q + 1'b1;
      end else if (out_finish) begin
        drain_active_q <= 1'b0;
      end
      if (fwd_finish) begin
        write_pass_q <= write_pass_q + 1'b1;
      end
    end
  end

  // Context records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= '0;
      aborted_q     <= '0;
      out_pending_q <= '0;
      out_end_q     <= '0;
      fwd_end_q     <= '0;
      data_start_q  <= '0;
    end else begin
      for (int p = 0; p < GLOBAL_PASSES; p++) begin
        if (start && (start_pass_q == GLOBAL_PASS_W'(p))) begin
          open_q[p]        <= 1'b1;
          aborted_q[p]     <= 1'b0;
          out_pending_q[p] <= 1'b1;
          out_end_q[p]     <= 1'b0;
          fwd_end_q[p]     <= 1'b0;
          data_start_q[p]  <= data_start;
        end else begin
          if (done[p]) begin
            open_q[p] <= 1'b0;
          end
          if (abort[p] && open_q[p]) begin
            aborted_q[p] <= 1'b1;
          end
          if (out_restart && (out_next_q == GLOBAL_PASS_W'(p))) begin
            out_pending_q[p] <= 1'b0;
          end
          if (out_finish && (out_pass_q == GLOBAL_PASS_W'(p))) begin
            out_end_q[p] <= 1'b1;
          end
          if (fwd_finish && (write_pass_q == GLOBAL_PASS_W'(p))) begin
            fwd_end_q[p] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < GLOBAL_PASSES; p++) begin
      owns_slot[p] = open_q[p] && !aborted_q[p];
      done[p] = open_q[p] &&
          (out_end_q[p] || (out_finish && (out_pass_q == GLOBAL_PASS_W'(p)))) &&
          (fwd_end_q[p] || (fwd_finish && (write_pass_q == GLOBAL_PASS_W'(p))));
    end
  end

endmodule
