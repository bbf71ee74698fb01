// Detector bank.
// The bank counts input words of eight samples into 256-bit segments and
// writes each word into the segment buffer of the core that owns its segment,
// and also into the neighbouring core that needs it as warm-up (block -1 of
// the next segment or block 8 of the previous one). A beat of three words can
// reach into the next segment, so it may be written to two cores. Segments go
// to the cores round-robin across sectors. Whole LLR blocks are read back from
// the cores in segment order into a word queue, which sends beats of IO_LANES.
module kr_det
  import kr_pkg::*;
#(
    parameter int unsigned LLR_W     = 6,
    parameter int unsigned DET_CORES = 10,
    parameter int unsigned IO_LANES  = 2 * LANES
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 start,
    input  logic [TARGET_TAPS-1:0][TARGET_W-1:0] target,
    input  logic [            7:0]               llr_scale,
    input  logic                                 in_valid,
    output logic                                 in_ready,
    input  logic [   IO_LANES-1:0][    EQ_W-1:0] in_sample,
    input  logic [   IO_LANES-1:0]               in_erasure,
    input  logic [   IO_LANES-1:0][   LLR_W-1:0] in_apriori,
    output logic                                 out_valid,
    input  logic                                 out_ready,
    output logic [   IO_LANES-1:0][   LLR_W-1:0] out_llr,
    output logic [   IO_LANES-1:0]               out_hard
);

  localparam int unsigned BEAT_WORDS = IO_LANES / LANES;
  localparam int unsigned BLOCK_WORDS = 4;
  localparam int unsigned SEGMENT_WORDS = 32;
  localparam int unsigned ENTRY_W = LLR_W + 1;
  localparam int unsigned CORE_W = $clog2(DET_CORES);
  localparam int unsigned WORD_W = $clog2(SEGMENT_WORDS);
  localparam int unsigned SEGMENT_BITS = SEGMENT_WORDS * LANES;
  localparam int unsigned RECORD_SEGMENTS = (RECORD_BITS + SEGMENT_BITS - 1) / SEGMENT_BITS;
  localparam int unsigned SEGMENT_W = $clog2(RECORD_SEGMENTS);
  localparam int unsigned LAST_SEGMENT_WORDS = RECORD_WORDS - (RECORD_SEGMENTS - 1) * SEGMENT_WORDS;
  localparam int unsigned RECORD_BEATS = (RECORD_WORDS + BEAT_WORDS - 1) / BEAT_WORDS;
  localparam int unsigned LAST_BEAT_WORDS = RECORD_WORDS - (RECORD_BEATS - 1) * BEAT_WORDS;
  localparam int unsigned BEAT_COUNT_W = $clog2(RECORD_BEATS);
  localparam logic [SEGMENT_W-1:0] LAST_SEGMENT = SEGMENT_W'(RECORD_SEGMENTS - 1);
  localparam logic [CORE_W-1:0] LAST_CORE = CORE_W'(DET_CORES - 1);
  localparam logic [3:0] BLOCK_BEFORE = 4'd0;
  localparam logic [3:0] BLOCK_AFTER = 4'd9;
  localparam logic [2:0] FULL_LAST_BLOCK = 3'(SEGMENT_WORDS / BLOCK_WORDS - 1);
  localparam logic [2:0] SHORT_LAST_BLOCK = 3'(LAST_SEGMENT_WORDS / BLOCK_WORDS - 1);
  localparam int unsigned QUEUE_WORDS = 16;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_WORDS);

  // A beat holds at most one word of each position in a block, and the
  // record ends on a whole block, which the last beat may pad
  if (IO_LANES % LANES != 0 || BEAT_WORDS < 2 || BEAT_WORDS > 3) begin : g_lanes_check
    $error("IO_LANES must be 16 or 24");
  end
  if (LAST_SEGMENT_WORDS % BLOCK_WORDS != 0) begin : g_record_check
    $error("record length must be a whole number of blocks");
  end

  typedef struct packed {
    logic [LLR_W-1:0] apriori;
    logic             erasure;
    logic [EQ_W-1:0]  value;
  } sample_t;

  typedef struct packed {
    logic [BLOCK_WORDS-1:0]      en;
    logic                        slot;
    logic [BLOCK_WORDS-1:0][3:0] block;
    logic                        close;
    logic                        first;
    logic                        last;
  } write_cmd_t;

  // Per-core wiring
  write_cmd_t [DET_CORES-1:0]                                          write_cmd_q;
  logic       [DET_CORES-1:0][            1:0]                         core_writable;
  logic       [DET_CORES-1:0]                                          core_read_en;
  logic       [DET_CORES-1:0]                                          core_release;
  logic       [DET_CORES-1:0][BLOCK_WORDS-1:0][LANES-1:0][ENTRY_W-1:0] core_read_data;
  logic       [DET_CORES-1:0][            1:0][      3:0]              core_blocks_done;

  // Input position, in words of the segment
  logic       [SEGMENT_W-1:0]                                          in_segment_q;
  logic       [   WORD_W-1:0]                                          in_word_q;
  logic       [   CORE_W-1:0]                                          in_core_q;
  logic                                                                in_lap_q;
  logic       [   CORE_W-1:0]                                          next_core;
  logic                                                                next_lap;
  logic       [   CORE_W-1:0]                                          prev_core;
  logic                                                                prev_lap;
  logic                                                                in_first_segment;
  logic                                                                in_last_segment;
  logic       [     WORD_W:0]                                          in_word_end;
  logic                                                                in_last_beat;
  logic                                                                need_next;
  logic                                                                need_prev;
  logic                                                                in_accept;

  assign next_core = (in_core_q == LAST_CORE) ? '0 : in_core_q + 1'b1;
  assign next_lap = (in_core_q == LAST_CORE) ? !in_lap_q : in_lap_q;
  assign prev_core = (in_core_q == '0) ? LAST_CORE : in_core_q - 1'b1;
  assign prev_lap = (in_core_q == '0) ? !in_lap_q : in_lap_q;
  assign in_first_segment = (in_segment_q == '0);
  assign in_last_segment = (in_segment_q == LAST_SEGMENT);
  assign in_word_end = (WORD_W + 1)'(in_word_q) + (WORD_W + 1)'(BEAT_WORDS);
  assign in_last_beat = in_word_end >= (WORD_W + 1)'(in_last_segment ? LAST_SEGMENT_WORDS :
                                                                       SEGMENT_WORDS);
  assign need_next = !in_last_segment && (in_word_end > (WORD_W + 1)'(SEGMENT_WORDS - BLOCK_WORDS));
  assign need_prev = !in_first_segment && (in_word_q < WORD_W'(BLOCK_WORDS));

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

  // A beat that runs past the segment leaves the next segment's words in it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_segment_q <= '0;
      in_word_q    <= '0;
      in_core_q    <= '0;
      in_lap_q     <= 1'b0;
    end else if (in_accept) begin
      if (in_last_beat) begin
        in_word_q    <= in_last_segment ? '0 : WORD_W'(in_word_end - (WORD_W + 1)'(SEGMENT_WORDS));
        in_segment_q <= in_last_segment ? '0 : in_segment_q + 1'b1;
        in_core_q    <= next_core;
        in_lap_q     <= next_lap;
      end else begin
        in_word_q <= WORD_W'(in_word_end);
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

  // Word placement. Word w of the beat lands at position w + in_word_q, in the
  // next segment past its end, and is written at its position in the block.
  logic [BEAT_WORDS-1:0]             beat_word_valid;
  logic [BEAT_WORDS-1:0]             beat_word_wrap;
  logic [BEAT_WORDS-1:0][WORD_W-1:0] beat_word_position;

  always_comb begin
    for (int w = 0; w < BEAT_WORDS; w++) begin
      logic [WORD_W:0] position;
      position = (WORD_W + 1)'(in_word_q) + (WORD_W + 1)'(w);
      beat_word_wrap[w] = position >= (WORD_W + 1)'(SEGMENT_WORDS);
      beat_word_position[w] = WORD_W'(position);
      beat_word_valid[w] = !in_last_segment || (position < (WORD_W + 1)'(LAST_SEGMENT_WORDS));
    end
  end

  // Segment writes, one cycle after the beat is taken
  logic    [TARGET_TAPS-1:0][TARGET_W-1:0] write_target_q;
  logic    [            7:0]               write_scale_q;
  sample_t [BLOCK_WORDS-1:0][   LANES-1:0] write_data_q;

  always_ff @(posedge clk) begin
    if (in_accept) begin
      write_target_q <= beat_target;
      write_scale_q  <= beat_scale;
      for (int w = 0; w < BEAT_WORDS; w++) begin
        for (int i = 0; i < LANES; i++) begin
          write_data_q[2'(beat_word_position[w])][i] <= '{
              apriori: in_apriori[w*LANES+i],
              erasure: in_erasure[w*LANES+i],
              value: in_sample[w*LANES+i]
          };
        end
      end
    end
  end

  // Commands of the three cores that a beat can reach: its own segment's,
  // the next one's (block -1, or its own words past the segment end) and
  // the previous one's (block 8)
  write_cmd_t own_cmd;
  write_cmd_t next_cmd;
  write_cmd_t prev_cmd;

  always_comb begin
    own_cmd = '{
        en: '0,
        slot: in_lap_q,
        block: '0,
        close: in_last_segment && in_last_beat,
        first: in_first_segment,
        last: in_last_segment
    };
    next_cmd = '{
        en: '0,
        slot: next_lap,
        block: '0,
        close: 1'b0,
        first: 1'b0,
        last: (in_segment_q + 1'b1) == LAST_SEGMENT
    };
    prev_cmd = '{en: '0, slot: prev_lap, block: '0, close: 1'b0, first: 1'b0, last: 1'b0};
    for (int w = 0; w < BEAT_WORDS; w++) begin
      logic [1:0] place;
      logic [3:0] block;
      place = 2'(beat_word_position[w]);
      block = 4'(beat_word_position[w][WORD_W-1:2]) + 1'b1;
      if (beat_word_wrap[w]) begin
        own_cmd.en[place] = 1'b1;
        own_cmd.block[place] = BLOCK_AFTER;
        next_cmd.en[place] = 1'b1;
        next_cmd.block[place] = block;
      end else if (beat_word_valid[w]) begin
        own_cmd.en[place] = 1'b1;
        own_cmd.block[place] = block;
        if (need_next && (block == BLOCK_AFTER - 1'b1)) begin
          next_cmd.en[place] = 1'b1;
          next_cmd.block[place] = BLOCK_BEFORE;
        end
        if (need_prev && (block == BLOCK_BEFORE + 1'b1)) begin
          prev_cmd.en[place] = 1'b1;
          prev_cmd.block[place] = BLOCK_AFTER;
          prev_cmd.close = prev_cmd.close || (place == 2'(BLOCK_WORDS - 1));
        end
      end
    end
  end

  write_cmd_t [DET_CORES-1:0] write_cmd;

  always_comb begin
    for (int c = 0; c < DET_CORES; c++) begin
      write_cmd[c] = '0;
      if (in_accept && (in_core_q == CORE_W'(c))) begin
        write_cmd[c] = own_cmd;
      end else if (in_accept && need_next && (next_core == CORE_W'(c))) begin
        write_cmd[c] = next_cmd;
      end else if (in_accept && need_prev && (prev_core == CORE_W'(c))) begin
        write_cmd[c] = prev_cmd;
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
  logic [2:0] out_block_q;
  logic       out_lap_q;

  for (genvar c = 0; c < DET_CORES; c++) begin : g_core
    kr_det_core #(
        .LLR_W(LLR_W)
    ) u_core (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .bank_core_write_en    (write_cmd_q[c].en),
        .bank_core_write_slot  (write_cmd_q[c].slot),
        .bank_core_write_block (write_cmd_q[c].block),
        .bank_core_write_close (write_cmd_q[c].close),
        .bank_core_write_first (write_cmd_q[c].first),
        .bank_core_write_last  (write_cmd_q[c].last),
        .bank_core_write_target(write_target_q),
        .bank_core_write_scale (write_scale_q),
        .bank_core_write_data  (write_data_q),
        .core_bank_writable    (core_writable[c]),
        .bank_core_read_en     (core_read_en[c]),
        .bank_core_read_slot   (out_lap_q),
        .bank_core_read_block  (out_block_q),
        .bank_core_release     (core_release[c]),
        .core_bank_read_data   (core_read_data[c]),
        .core_bank_blocks_done (core_blocks_done[c])
    );
  end

  // Output position, in blocks of the segment
  logic [   SEGMENT_W-1:0]                         out_segment_q;
  logic [      CORE_W-1:0]                         out_core_q;
  logic                                            out_last_segment;
  logic                                            out_last_block;
  logic [             3:0]                         out_blocks_done;
  logic                                            out_block_ready;
  logic                                            out_issue;
  logic [       QUEUE_W:0]                         out_queue_used;
  logic                                            read_pending_q;
  logic [      CORE_W-1:0]                         read_core_q;

  // Output queue of words
  logic [ QUEUE_WORDS-1:0][LANES-1:0][ENTRY_W-1:0] queue_data_q;
  logic [       QUEUE_W:0]                         queue_count_q;
  logic [     QUEUE_W-1:0]                         queue_head_q;
  logic [     QUEUE_W-1:0]                         queue_tail_q;
  logic [BEAT_COUNT_W-1:0]                         out_beat_q;
  logic                                            out_last_beat;
  logic [       QUEUE_W:0]                         queue_pop_words;
  logic                                            queue_push;
  logic                                            queue_pop;

  assign out_last_segment = (out_segment_q == LAST_SEGMENT);
  assign out_last_block = out_block_q == (out_last_segment ? SHORT_LAST_BLOCK : FULL_LAST_BLOCK);
  assign out_blocks_done = core_blocks_done[core_index(out_core_q)][out_lap_q];
  assign out_block_ready = out_blocks_done > {1'b0, out_block_q};

  // Reads are issued only with room for every word in flight, so the queue
  // never needs out_ready in the same cycle.
  assign out_queue_used = queue_count_q + (read_pending_q ? (QUEUE_W + 1)'(BLOCK_WORDS) : '0);
  assign out_issue = out_block_ready &&
      (out_queue_used <= (QUEUE_W + 1)'(QUEUE_WORDS - BLOCK_WORDS));

  always_comb begin
    core_read_en = '0;
    core_release = '0;
    core_read_en[out_core_q] = out_issue;
    core_release[out_core_q] = out_issue && out_last_block;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_segment_q  <= '0;
      out_block_q    <= '0;
      out_core_q     <= '0;
      out_lap_q      <= 1'b0;
      read_pending_q <= 1'b0;
      read_core_q    <= '0;
    end else begin
      read_pending_q <= out_issue;
      if (out_issue) begin
        read_core_q <= out_core_q;
        if (out_last_block) begin
          out_block_q   <= '0;
          out_segment_q <= out_last_segment ? '0 : out_segment_q + 1'b1;
          out_core_q    <= (out_core_q == LAST_CORE) ? '0 : out_core_q + 1'b1;
          out_lap_q     <= (out_core_q == LAST_CORE) ? !out_lap_q : out_lap_q;
        end else begin
          out_block_q <= out_block_q + 1'b1;
        end
      end
    end
  end

  // The last beat of a record carries the words that are left, and the next
  // record starts with a new beat
  assign out_last_beat = (out_beat_q == BEAT_COUNT_W'(RECORD_BEATS - 1));
  assign queue_pop_words = (QUEUE_W + 1)'(out_last_beat ? LAST_BEAT_WORDS : BEAT_WORDS);
  assign queue_push = read_pending_q;
  assign queue_pop = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      out_beat_q    <= '0;
    end else begin
      queue_count_q <= queue_count_q + (queue_push ? (QUEUE_W + 1)'(BLOCK_WORDS) : '0) -
          (queue_pop ? queue_pop_words : '0);
      if (queue_push) begin
        queue_tail_q <= queue_tail_q + QUEUE_W'(BLOCK_WORDS);
      end
      if (queue_pop) begin
        queue_head_q <= queue_head_q + QUEUE_W'(queue_pop_words);
        out_beat_q   <= out_last_beat ? '0 : out_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      for (int w = 0; w < BLOCK_WORDS; w++) begin
        queue_data_q[queue_tail_q+QUEUE_W'(w)] <= core_read_data[core_index(read_core_q)][w];
      end
    end
  end

  assign out_valid = rst_n && (queue_count_q >= queue_pop_words);

  // Lanes past the record's end in its last beat are zero
  always_comb begin
    for (int w = 0; w < BEAT_WORDS; w++) begin
      for (int i = 0; i < LANES; i++) begin
        {out_hard[w*LANES+i], out_llr[w*LANES+i]} =
            ((QUEUE_W + 1)'(w) < queue_pop_words) ? queue_data_q[queue_head_q+QUEUE_W'(w)][i] : '0;
      end
    end
  end

  // A core number read from a register is taken as 0 past the last core, so
  // that no read can leave its array
  function automatic logic [CORE_W-1:0] core_index(input logic [CORE_W-1:0] core);
    return (core > LAST_CORE) ? '0 : core;
  endfunction

endmodule
