// Sync-mark search over the hard decisions of accepted input beats.
// For each of the 16 positions of a beat we XOR the last 24 hard decisions with
// both marks and count the differing bits in two stages. Positions inside the
// active window are ranked by distance, the best match of the window is kept, and
// the framing is decided five cycles after the beat holding the window's end.
module kr_sync_search
  import kr_pkg::*;
#(
    parameter  int unsigned PREAMBLE_OFFSET = READ_LEAD_MAX_BITS / 2,
    parameter  int unsigned SYNC_WINDOW     = READ_LEAD_MAX_BITS / 2 + SM1_SEARCH_BITS,
    localparam int unsigned BEAT_LANES      = 2 * LANES,
    localparam int unsigned RECORD_BEATS    = RECORD_WORDS * LANES / BEAT_LANES,
    localparam int unsigned BEAT_INDEX_W    = $clog2(RECORD_BEATS),
    localparam int unsigned STREAM_BIT_W    = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                    beat_valid,
    input logic [BEAT_INDEX_W-1:0] beat_index,
    input logic [  BEAT_LANES-1:0] beat_hard,

    output logic                     decide_valid,
    output mark_e                    decide_mark,
    output logic  [STREAM_BIT_W-1:0] decide_start
);

  localparam int unsigned LANE_W = $clog2(BEAT_LANES);
  localparam int unsigned HISTORY_BITS = MARK_BITS - 1;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_BITS = MARK_BITS / GROUPS;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_BITS + 1);
  localparam int unsigned DISTANCE_W = $clog2(MARK_BITS + 1);
  localparam int unsigned MAX_ERRORS = 2;
  localparam int unsigned LEVELS = MAX_ERRORS + 1;
  localparam int unsigned MARKS = 2;

  // Window of the last mark bit, in stream bits
  localparam int unsigned MARK1_LAST = PREAMBLE_OFFSET + MARK1_START + MARK_BITS - 1;
  localparam int unsigned MARK_SPACING = MARK2_START - MARK1_START;
  localparam int unsigned WINDOW1_FIRST = MARK1_LAST - SYNC_WINDOW;
  localparam int unsigned WINDOW1_LAST = MARK1_LAST + SYNC_WINDOW;
  localparam int unsigned WINDOW2_FIRST = WINDOW1_FIRST + MARK_SPACING;
  localparam int unsigned WINDOW2_LAST = WINDOW1_LAST + MARK_SPACING;
  localparam int unsigned WINDOW1_END_BEAT = WINDOW1_LAST / BEAT_LANES;
  localparam int unsigned WINDOW2_END_BEAT = WINDOW2_LAST / BEAT_LANES;

  typedef enum logic [1:0] {
    SEARCH_IDLE,
    SEARCH_MARK1,
    SEARCH_MARK2
  } search_state_e;

  // Mark bit 23 is sent first, so it meets the oldest bit of the window
  function automatic logic [MARK_BITS-1:0] stream_order(input logic [MARK_BITS-1:0] mark);
    logic [MARK_BITS-1:0] reversed;
    for (int b = 0; b < MARK_BITS; b++) begin
      reversed[b] = mark[MARK_BITS-1-b];
    end
    return reversed;
  endfunction

  function automatic logic [GROUP_COUNT_W-1:0] count_ones(input logic [GROUP_BITS-1:0] bits);
    logic [GROUP_COUNT_W-1:0] count;
    count = '0;
    for (int b = 0; b < GROUP_BITS; b++) begin
      count = count + GROUP_COUNT_W'(bits[b]);
    end
    return count;
  endfunction

  localparam logic [MARKS-1:0][MARK_BITS-1:0] MARK_PATTERN = {
    stream_order(kr_code_pkg::SYNC_MARK2), stream_order(kr_code_pkg::SYNC_MARK1)
  };

  // Stage 1: history and window lanes
  logic [HISTORY_BITS-1:0] history_q;
  logic [HISTORY_BITS+BEAT_LANES-1:0] bits_s1_q;
  logic valid_s1_q;
  logic [BEAT_INDEX_W-1:0] index_s1_q;
  logic [MARKS-1:0][BEAT_LANES-1:0] window_s1_q;
  logic [MARKS-1:0][BEAT_LANES-1:0] window_s0;
  logic [HISTORY_BITS+BEAT_LANES-1:0] bits_s0;

  assign bits_s0 = {beat_hard, history_q};

  always_comb begin
    for (int lane = 0; lane < BEAT_LANES; lane++) begin
      logic [STREAM_BIT_W-1:0] position;
      position = STREAM_BIT_W'({beat_index, LANE_W'(lane)});
      window_s0[0][lane] = (position >= STREAM_BIT_W'(WINDOW1_FIRST))
          && (position <= STREAM_BIT_W'(WINDOW1_LAST));
      window_s0[1][lane] = (position >= STREAM_BIT_W'(WINDOW2_FIRST))
          && (position <= STREAM_BIT_W'(WINDOW2_LAST));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else if (beat_valid) begin
      history_q <= bits_s0[HISTORY_BITS+BEAT_LANES-1:BEAT_LANES];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      bits_s1_q   <= bits_s0;
      index_s1_q  <= beat_index;
      window_s1_q <= window_s0;
    end
  end

  // Stage 2: differing bits counted in groups
  logic valid_s2_q;
  logic [BEAT_INDEX_W-1:0] index_s2_q;
  logic [MARKS-1:0][BEAT_LANES-1:0] window_s2_q;
  logic [MARKS-1:0][BEAT_LANES-1:0][GROUPS-1:0][GROUP_COUNT_W-1:0] groups_s2_q;
  logic [MARKS-1:0][BEAT_LANES-1:0][GROUPS-1:0][GROUP_COUNT_W-1:0] groups_s1;

  always_comb begin
    for (int mark = 0; mark < MARKS; mark++) begin
      for (int lane = 0; lane < BEAT_LANES; lane++) begin
        logic [MARK_BITS-1:0] differ;
        differ = bits_s1_q[lane+:MARK_BITS] ^ MARK_PATTERN[mark];
        for (int group = 0; group < GROUPS; group++) begin
          groups_s1[mark][lane][group] = count_ones(differ[group*GROUP_BITS+:GROUP_BITS]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      index_s2_q  <= index_s1_q;
      window_s2_q <= window_s1_q;
      groups_s2_q <= groups_s1;
    end
  end

  // Stage 3: distance levels of the window lanes
  logic valid_s3_q;
  logic [BEAT_INDEX_W-1:0] index_s3_q;
  logic [LEVELS-1:0][BEAT_LANES-1:0] level_s3_q;
  logic [LEVELS-1:0][BEAT_LANES-1:0] level_s2;

  always_comb begin
    level_s2 = '0;
    for (int mark = 0; mark < MARKS; mark++) begin
      for (int lane = 0; lane < BEAT_LANES; lane++) begin
        logic [DISTANCE_W-1:0] distance;
        distance = '0;
        for (int group = 0; group < GROUPS; group++) begin
          distance = distance + DISTANCE_W'(groups_s2_q[mark][lane][group]);
        end
        for (int level = 0; level < LEVELS; level++) begin
          if (window_s2_q[mark][lane] && distance == DISTANCE_W'(level)) begin
            level_s2[level][lane] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3_q <= 1'b0;
    end else begin
      valid_s3_q <= valid_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2_q) begin
      index_s3_q <= index_s2_q;
      level_s3_q <= level_s2;
    end
  end

  // Stage 4: best lane of the beat
  logic valid_s4_q;
  logic [BEAT_INDEX_W-1:0] index_s4_q;
  logic found_s4_q;
  logic [1:0] level_s4_q;
  logic [LANE_W-1:0] lane_s4_q;
  logic [LEVELS-1:0] level_any_s3;
  logic [LEVELS-1:0][LANE_W-1:0] level_lane_s3;
  logic found_s3;
  logic [1:0] level_s3;
  logic [LANE_W-1:0] lane_s3;

  always_comb begin
    for (int level = 0; level < LEVELS; level++) begin
      level_any_s3[level]  = |level_s3_q[level];
      level_lane_s3[level] = '0;
      for (int lane = BEAT_LANES - 1; lane >= 0; lane--) begin
        if (level_s3_q[level][lane]) begin
          level_lane_s3[level] = LANE_W'(lane);
        end
      end
    end

    found_s3 = |level_any_s3;
    level_s3 = 2'd2;
    lane_s3  = level_lane_s3[2];
    if (level_any_s3[1]) begin
      level_s3 = 2'd1;
      lane_s3  = level_lane_s3[1];
    end
    if (level_any_s3[0]) begin
      level_s3 = 2'd0;
      lane_s3  = level_lane_s3[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4_q <= 1'b0;
    end else begin
      valid_s4_q <= valid_s3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3_q) begin
      index_s4_q <= index_s3_q;
      found_s4_q <= found_s3;
      level_s4_q <= level_s3;
      lane_s4_q  <= lane_s3;
    end
  end

  // Stage 5: best of the window and the decision
  search_state_e state_q;
  logic best_found_q;
  logic [1:0] best_level_q;
  logic [STREAM_BIT_W-1:0] best_last_q;
  logic decide_valid_q;
  mark_e decide_mark_q;
  logic [STREAM_BIT_W-1:0] decide_start_q;

  search_state_e state_next;
  logic best_clear;
  logic decide_next;
  mark_e decide_mark_next;
  logic beat_better;
  logic merged_found;
  logic [1:0] merged_level;
  logic [STREAM_BIT_W-1:0] merged_last;
  logic [STREAM_BIT_W-1:0] merged_start;
  logic window1_end;
  logic window2_end;

  assign beat_better  = found_s4_q && (!best_found_q || level_s4_q < best_level_q);
  assign merged_found = best_found_q || found_s4_q;
  assign merged_level = beat_better ? level_s4_q : best_level_q;
  assign merged_last  = beat_better ? STREAM_BIT_W'({index_s4_q, lane_s4_q}) : best_last_q;
  assign window1_end  = index_s4_q == BEAT_INDEX_W'(WINDOW1_END_BEAT);
  assign window2_end  = index_s4_q == BEAT_INDEX_W'(WINDOW2_END_BEAT);

  always_comb begin
    state_next       = state_q;
    best_clear       = 1'b0;
    decide_next      = 1'b0;
    decide_mark_next = MARK_NONE;

    if (index_s4_q == '0) begin
      state_next = SEARCH_MARK1;
      best_clear = 1'b1;
    end else if (state_q == SEARCH_MARK1 && window1_end) begin
      best_clear = 1'b1;
      if (merged_found) begin
        state_next       = SEARCH_IDLE;
        decide_next      = 1'b1;
        decide_mark_next = MARK_SM1;
      end else begin
        state_next = SEARCH_MARK2;
      end
    end else if (state_q == SEARCH_MARK2 && window2_end) begin
      state_next  = SEARCH_IDLE;
      best_clear  = 1'b1;
      decide_next = 1'b1;
      if (merged_found) begin
        decide_mark_next = MARK_SM2;
      end
    end
  end

  // SM2 ends 1,176 bits after SM1, so both marks give the data start of SM1
  assign merged_start = (decide_mark_next == MARK_SM2) ?
      merged_last + STREAM_BIT_W'(1) - STREAM_BIT_W'(MARK_SPACING) :
      merged_last + STREAM_BIT_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= SEARCH_IDLE;
      best_found_q <= 1'b0;
    end else if (valid_s4_q) begin
      state_q      <= state_next;
      best_found_q <= merged_found && !best_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4_q) begin
      best_level_q <= merged_level;
      best_last_q  <= merged_last;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_valid_q <= 1'b0;
      decide_mark_q  <= MARK_NONE;
    end else begin
      decide_valid_q <= valid_s4_q && decide_next;
      if (valid_s4_q && decide_next) begin
        decide_mark_q <= decide_mark_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4_q && decide_next) begin
      decide_start_q <= merged_start;
    end
  end

  assign decide_valid = decide_valid_q;
  assign decide_mark  = decide_mark_q;
  assign decide_start = decide_start_q;

endmodule
