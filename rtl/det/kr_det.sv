// Detector bank.
// The bank counts input beats into 256-bit segments and writes each beat into
// the segment buffer of the core that owns its segment, and also into the
// neighbouring core that needs it as warm-up (block -1 of the next segment or
// block 8 of the previous one). Segments go to the cores round-robin across
// sectors. LLR words are read back from the cores in segment order through a
// short output queue.
module kr_det
  import kr_pkg::*;
#(
    parameter int unsigned LLR_W     = 6,
    parameter int unsigned DET_CORES = 10
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 start,
    input  logic [TARGET_TAPS-1:0][TARGET_W-1:0] target,
    input  logic [            7:0]               llr_scale,
    input  logic                                 in_valid,
    output logic                                 in_ready,
    input  logic [    2*LANES-1:0][    EQ_W-1:0] in_sample,
    input  logic [    2*LANES-1:0]               in_erasure,
    input  logic [    2*LANES-1:0][   LLR_W-1:0] in_apriori,
    output logic                                 out_valid,
    input  logic                                 out_ready,
    output logic [    2*LANES-1:0][   LLR_W-1:0] out_llr,
    output logic [    2*LANES-1:0]               out_hard
);

  localparam int unsigned BEAT = 2 * LANES;
  localparam int unsigned ENTRY_W = LLR_W + 1;
  localparam int unsigned CORE_W = $clog2(DET_CORES);
  localparam int unsigned WORD_W = 4;
  localparam int unsigned SEGMENT_BITS = 256;
  localparam int unsigned RECORD_SEGMENTS = (RECORD_BITS + SEGMENT_BITS - 1) / SEGMENT_BITS;
  localparam int unsigned SEGMENT_W = $clog2(RECORD_SEGMENTS);
  localparam int unsigned LAST_SEGMENT_BITS = RECORD_BITS - (RECORD_SEGMENTS - 1) * SEGMENT_BITS;
  localparam int unsigned LAST_SEGMENT_WORDS = LAST_SEGMENT_BITS / BEAT;
  localparam logic [SEGMENT_W-1:0] LAST_SEGMENT = SEGMENT_W'(RECORD_SEGMENTS - 1);
  localparam logic [WORD_W-1:0] FULL_LAST_WORD = '1;
  localparam logic [WORD_W-1:0] SHORT_LAST_WORD = WORD_W'(LAST_SEGMENT_WORDS - 1);
  localparam logic [CORE_W-1:0] LAST_CORE = CORE_W'(DET_CORES - 1);
  localparam logic [3:0] BLOCK_BEFORE = 4'd0;
  localparam logic [3:0] BLOCK_AFTER = 4'd9;
  localparam int unsigned QUEUE_DEPTH = 3;
  localparam int unsigned QUEUE_W = 2;

  if (LAST_SEGMENT_BITS % BEAT != 0) begin : g_record_check
    $error("record length must be a whole number of beats");
  end

  typedef struct packed {
    logic [LLR_W-1:0] apriori;
    logic             erasure;
    logic [EQ_W-1:0]  value;
  } sample_t;

  typedef struct packed {
    logic       en;
    logic       slot;
    logic [3:0] block;
    logic       half;
    logic       close;
    logic       first;
    logic       last;
  } write_cmd_t;

  // Per-core wiring
  write_cmd_t [DET_CORES-1:0]                        write_cmd_q;
  logic       [DET_CORES-1:0][     1:0]              core_writable;
  logic       [DET_CORES-1:0]                        core_read_en;
  logic       [DET_CORES-1:0]                        core_release;
  logic       [DET_CORES-1:0][BEAT-1:0][ENTRY_W-1:0] core_read_data;
  logic       [DET_CORES-1:0][     1:0][        3:0] core_blocks_done;

  // Input position
  logic       [SEGMENT_W-1:0]                        in_segment_q;
  logic       [   WORD_W-1:0]                        in_word_q;
  logic       [   CORE_W-1:0]                        in_core_q;
  logic                                              in_lap_q;
  logic       [   CORE_W-1:0]                        next_core;
  logic                                              next_lap;
  logic       [   CORE_W-1:0]                        prev_core;
  logic                                              prev_lap;
  logic                                              in_first_segment;
  logic                                              in_last_segment;
  logic                                              in_last_word;
  logic                                              need_next;
  logic                                              need_prev;
  logic                                              in_accept;

  assign next_core = (in_core_q == LAST_CORE) ? '0 : in_core_q + 1'b1;
  assign next_lap = (in_core_q == LAST_CORE) ? !in_lap_q : in_lap_q;
  assign prev_core = (in_core_q == '0) ? LAST_CORE : in_core_q - 1'b1;
  assign prev_lap = (in_core_q == '0) ? !in_lap_q : in_lap_q;
  assign in_first_segment = (in_segment_q == '0);
  assign in_last_segment = (in_segment_q == LAST_SEGMENT);
  assign in_last_word = in_word_q == (in_last_segment ? SHORT_LAST_WORD : FULL_LAST_WORD);
  assign need_next = !in_last_segment && (in_word_q >= (FULL_LAST_WORD - 1'b1));
  assign need_prev = !in_first_segment && (in_word_q <= WORD_W'(1));

  // The input stays closed in reset and in the first cycle after it. Both
  // ports also look at the reset itself, so they are closed from the moment
  // it is asserted, before any clock edge.
  logic alive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  logic in_writable;
  logic next_writable;
  logic prev_writable;

  assign in_writable = core_writable[core_index(in_core_q)][in_lap_q];
  assign next_writable = core_writable[core_index(next_core)][next_lap];
  assign prev_writable = core_writable[core_index(prev_core)][prev_lap];
  assign in_ready = rst_n && alive_q && in_writable && (!need_next || next_writable) &&
      (!need_prev || prev_writable);
  assign in_accept = in_valid && in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_segment_q <= '0;
      in_word_q    <= '0;
      in_core_q    <= '0;
      in_lap_q     <= 1'b0;
    end else if (in_accept) begin
      if (in_last_word) begin
        in_word_q    <= '0;
        in_segment_q <= in_last_segment ? '0 : in_segment_q + 1'b1;
        in_core_q    <= next_core;
        in_lap_q     <= next_lap;
      end else begin
        in_word_q <= in_word_q + 1'b1;
      end
    end
  end

  // Sector settings, taken with the start beat
  logic [TARGET_TAPS-1:0][TARGET_W-1:0] sector_target_q;
  logic [            7:0]               sector_scale_q;
  logic [TARGET_TAPS-1:0][TARGET_W-1:0] beat_target;
  logic [            7:0]               beat_scale;

  assign beat_target = start ? target : sector_target_q;
  assign beat_scale  = start ? llr_scale : sector_scale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sector_target_q <= '0;
      sector_scale_q  <= '0;
    end else if (in_accept && start) begin
      sector_target_q <= target;
      sector_scale_q  <= llr_scale;
    end
  end

  // Segment writes, one cycle after the beat is taken
  logic    [TARGET_TAPS-1:0][TARGET_W-1:0] write_target_q;
  logic    [            7:0]               write_scale_q;
  sample_t [       BEAT-1:0]               write_data_q;

  always_ff @(posedge clk) begin
    if (in_accept) begin
      write_target_q <= beat_target;
      write_scale_q  <= beat_scale;
      for (int i = 0; i < BEAT; i++) begin
        write_data_q[i] <= '{
            apriori: in_apriori[i],
            erasure: in_erasure[i],
            value: in_sample[i]
        };
      end
    end
  end

  write_cmd_t [DET_CORES-1:0] write_cmd;

  always_comb begin
    for (int c = 0; c < DET_CORES; c++) begin
      write_cmd[c] = '0;
      if (in_accept && (in_core_q == CORE_W'(c))) begin
        write_cmd[c] = '{
            en: 1'b1,
            slot: in_lap_q,
            block: {1'b0, in_word_q[WORD_W-1:1]} + 1'b1,
            half: in_word_q[0],
            close: in_last_segment && in_last_word,
            first: in_first_segment,
            last: in_last_segment
        };
      end else if (in_accept && need_next && (next_core == CORE_W'(c))) begin
        write_cmd[c] = '{
            en: 1'b1,
            slot: next_lap,
            block: BLOCK_BEFORE,
            half: in_word_q[0],
            close: 1'b0,
            first: 1'b0,
            last: (in_segment_q + 1'b1) == LAST_SEGMENT
        };
      end else if (in_accept && need_prev && (prev_core == CORE_W'(c))) begin
        write_cmd[c] = '{
            en: 1'b1,
            slot: prev_lap,
            block: BLOCK_AFTER,
            half: in_word_q[0],
            close: in_word_q[0],
            first: 1'b0,
            last: 1'b0
        };
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_cmd_q <= '0;
    end else begin
      write_cmd_q <= write_cmd;
    end
  end

  // Cores
  logic [WORD_W-1:0] out_word_q;
  logic              out_lap_q;

  for (genvar c = 0; c < DET_CORES; c++) begin : g_core
    kr_det_core #(
        .LLR_W(LLR_W)
    ) u_core (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .bank_core_write_en    (write_cmd_q[c].en),
        .bank_core_write_slot  (write_cmd_q[c].slot),
        .bank_core_write_block (write_cmd_q[c].block),
        .bank_core_write_half  (write_cmd_q[c].half),
        .bank_core_write_close (write_cmd_q[c].close),
        .bank_core_write_first (write_cmd_q[c].first),
        .bank_core_write_last  (write_cmd_q[c].last),
        .bank_core_write_target(write_target_q),
        .bank_core_write_scale (write_scale_q),
        .bank_core_write_data  (write_data_q),
        .core_bank_writable    (core_writable[c]),
        .bank_core_read_en     (core_read_en[c]),
        .bank_core_read_slot   (out_lap_q),
        .bank_core_read_word   (out_word_q),
        .bank_core_release     (core_release[c]),
        .core_bank_read_data   (core_read_data[c]),
        .core_bank_blocks_done (core_blocks_done[c])
    );
  end

  // Output position
  logic [  SEGMENT_W-1:0]                        out_segment_q;
  logic [     CORE_W-1:0]                        out_core_q;
  logic                                          out_last_segment;
  logic                                          out_last_word;
  logic [            3:0]                        out_blocks_done;
  logic                                          out_word_ready;
  logic                                          out_issue;
  logic [      QUEUE_W:0]                        out_queue_used;
  logic                                          read_pending_q;
  logic [     CORE_W-1:0]                        read_core_q;

  // Output queue
  logic [QUEUE_DEPTH-1:0][BEAT-1:0][ENTRY_W-1:0] queue_data_q;
  logic [    QUEUE_W-1:0]                        queue_count_q;
  logic [    QUEUE_W-1:0]                        queue_head_q;
  logic [    QUEUE_W-1:0]                        queue_tail_q;
  logic                                          queue_push;
  logic                                          queue_pop;

  assign out_last_segment = (out_segment_q == LAST_SEGMENT);
  assign out_last_word = out_word_q == (out_last_segment ? SHORT_LAST_WORD : FULL_LAST_WORD);
  assign out_blocks_done = core_blocks_done[core_index(out_core_q)][out_lap_q];
  assign out_word_ready = out_blocks_done > {1'b0, out_word_q[WORD_W-1:1]};

  // Reads are issued only with room for every word in flight, so the queue
  // never needs out_ready in the same cycle.
  assign out_queue_used = (QUEUE_W + 1)'(queue_count_q) + (QUEUE_W + 1)'(read_pending_q);
  assign out_issue = out_word_ready && (out_queue_used < (QUEUE_W + 1)'(QUEUE_DEPTH));

  always_comb begin
    core_read_en = '0;
    core_release = '0;
    core_read_en[out_core_q] = out_issue;
    core_release[out_core_q] = out_issue && out_last_word;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_segment_q  <= '0;
      out_word_q     <= '0;
      out_core_q     <= '0;
      out_lap_q      <= 1'b0;
      read_pending_q <= 1'b0;
      read_core_q    <= '0;
    end else begin
      read_pending_q <= out_issue;
      if (out_issue) begin
        read_core_q <= out_core_q;
        if (out_last_word) begin
          out_word_q    <= '0;
          out_segment_q <= out_last_segment ? '0 : out_segment_q + 1'b1;
          out_core_q    <= (out_core_q == LAST_CORE) ? '0 : out_core_q + 1'b1;
          out_lap_q     <= (out_core_q == LAST_CORE) ? !out_lap_q : out_lap_q;
        end else begin
          out_word_q <= out_word_q + 1'b1;
        end
      end
    end
  end

  assign queue_push = read_pending_q;
  assign queue_pop  = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
    end else begin
      if (queue_push) begin
        queue_tail_q <= (queue_tail_q == QUEUE_W'(QUEUE_DEPTH - 1)) ? '0 : queue_tail_q + 1'b1;
      end
      if (queue_pop) begin
        queue_head_q <= (queue_head_q == QUEUE_W'(QUEUE_DEPTH - 1)) ? '0 : queue_head_q + 1'b1;
      end
      if (queue_push && !queue_pop) begin
        queue_count_q <= queue_count_q + 1'b1;
      end else if (queue_pop && !queue_push) begin
        queue_count_q <= queue_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_data_q[queue_tail_q] <= core_read_data[core_index(read_core_q)];
    end
  end

  assign out_valid = rst_n && (queue_count_q != '0);

  always_comb begin
    for (int i = 0; i < BEAT; i++) begin
      {out_hard[i], out_llr[i]} = queue_data_q[queue_index(queue_head_q)][i];
    end
  end

  // Core and queue numbers read from registers are taken as 0 past the last
  // entry, so that no read can leave its array
  function automatic logic [CORE_W-1:0] core_index(input logic [CORE_W-1:0] core);
    return (core > LAST_CORE) ? '0 : core;
  endfunction

  function automatic logic [QUEUE_W-1:0] queue_index(input logic [QUEUE_W-1:0] entry);
    return (32'(entry) < QUEUE_DEPTH) ? entry : '0;
  endfunction

endmodule
