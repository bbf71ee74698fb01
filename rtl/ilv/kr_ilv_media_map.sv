// Stream-to-media position tracker for the global bank's 24-wide beats.
// From the data start D0 it follows, beat by beat, which lanes carry media
// data and where they sit in the transposer groups, and which lanes carry a
// sync-mark bit. A beat never holds data of both blocks, because that would
// take 26 lanes across SM2, so one block offset serves the whole beat.
module kr_ilv_media_map
  import kr_pkg::*;
  import kr_code_pkg::*;
  import kr_ilv_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                restart,
    input logic [STREAM_W-1:0] data_start,
    input logic                advance,

    output logic        [SAMPLE_WORD_W-1:0] word,
    output logic                            beat_first,
    output logic                            beat_last,
    output logic        [      GROUP_W-1:0] group,
    output logic signed [      LOCAL_W-1:0] local_index,
    output logic        [ GLOBAL_LANES-1:0] data_mask,
    output logic        [ GLOBAL_LANES-1:0] mark_mask,
    output logic        [ GLOBAL_LANES-1:0] mark_bit,
    output logic                            straddle,
    output logic                            group_end
);

  localparam int unsigned MEDIA_LANES = GLOBAL_LANES;
  localparam int unsigned GROUP = GROUP_ENTRIES;
  localparam int unsigned BEATS = GLOBAL_BEATS;
  localparam int signed SM2_FIRST = BLOCK0_BITS;
  localparam int signed BLOCK1_FIRST = BLOCK0_BITS + MARK_BITS;
  localparam int signed DATA_END = MEDIA_BITS + MARK_BITS;
  localparam int signed NEXT_LAST_LANE = 2 * MEDIA_LANES - 1;

  logic [GLOBAL_BEAT_W-1:0] beat_q;
  logic [SAMPLE_WORD_W-1:0] word_q;
  logic signed [POSITION_W-1:0] relative_q;
  logic signed [LOCAL_W-1:0] local_q;
  logic [GROUP_W-1:0] group_q;
  logic block1_q;

  typedef struct packed {
    logic [MEDIA_LANES-1:0] data_mask;
    logic [MEDIA_LANES-1:0] mark_mask;
    logic [MEDIA_LANES-1:0] mark_bit;
    logic                   straddle;
    logic                   group_end;
  } lanes_t;

  // The next beat's lanes are found by comparing the current position with
  // constants, and the first beat's by comparing the data start, so that
  // no adder sits in front of the lane compares. The handshake only selects
  // between the candidates.
  logic block1_step;
  logic wrap_step;
  logic signed [LOCAL_W-1:0] local_next;
  logic signed [LOCAL_W-1:0] local_wrapped;
  lanes_t first_lanes;
  lanes_t step_lanes;
  logic [MEDIA_LANES-1:0] step_sm1;
  logic [MEDIA_LANES-1:0] step_sm2;
  logic [MEDIA_LANES-1:0][MARK_INDEX_W-1:0] step_sm1_index;
  logic [MEDIA_LANES-1:0][MARK_INDEX_W-1:0] step_sm2_index;
  logic [MEDIA_LANES-1:0][LOCAL_W-1:0] step_limit;
  logic [MEDIA_LANES-1:0][MARK_INDEX_W-1:0] first_sm1_index;

  // The first beat whose last lane reaches block 1 steps the media index back
  // by the mark length
  assign block1_step = !block1_q && (relative_q >= $signed(
      POSITION_W'(BLOCK1_FIRST - NEXT_LAST_LANE)
  ));
  // The sums with and without the wrap are formed side by side
  assign local_next = block1_step ? local_q + LOCAL_W'(MEDIA_LANES - MARK_BITS) :
      local_q + LOCAL_W'(MEDIA_LANES);
  assign local_wrapped = block1_step ? local_q + LOCAL_W'(MEDIA_LANES - MARK_BITS - GROUP) :
      local_q + LOCAL_W'(MEDIA_LANES - GROUP);
  assign wrap_step = block1_step ? (local_q >= $signed(
      LOCAL_W'(GROUP - (MEDIA_LANES - MARK_BITS))
  )) : (local_q >= $signed(
      LOCAL_W'(GROUP - MEDIA_LANES)
  ));

  // Lane i of the next beat sits MEDIA_LANES + i past the current position
  always_comb begin
    step_lanes = '0;
    for (int i = 0; i < MEDIA_LANES; i++) begin
      step_lanes.data_mask[i] = ((relative_q >= $signed(POSITION_W'(-(MEDIA_LANES + i)))) &&
                                 (relative_q < $signed(POSITION_W'(SM2_FIRST - (MEDIA_LANES + i)))))
          || ((relative_q >= $signed(POSITION_W'(BLOCK1_FIRST - (MEDIA_LANES + i)))) &&
              (relative_q < $signed(POSITION_W'(DATA_END - (MEDIA_LANES + i)))));
      step_sm1[i] = (relative_q >= $signed(POSITION_W'(-MARK_BITS - (MEDIA_LANES + i)))) &&
          (relative_q < $signed(POSITION_W'(-(MEDIA_LANES + i))));
      step_sm2[i] = (relative_q >= $signed(POSITION_W'(SM2_FIRST - (MEDIA_LANES + i)))) &&
          (relative_q < $signed(POSITION_W'(BLOCK1_FIRST - (MEDIA_LANES + i))));
      step_sm1_index[i] = MARK_INDEX_W'(-relative_q - POSITION_W'(MEDIA_LANES + i + 1));
      step_sm2_index[i] = MARK_INDEX_W'(POSITION_W'(BLOCK1_FIRST - 1 - (MEDIA_LANES + i)) -
                                        relative_q);
      step_lanes.mark_mask[i] = step_sm1[i] || step_sm2[i];
      step_lanes.mark_bit[i] = step_sm1[i] ? SYNC_MARK1[step_sm1_index[i]] :
          step_sm2[i] && SYNC_MARK2[step_sm2_index[i]];

      // Entry local_next + i, which a wrap moves into the next group, where it
      // can neither cross nor end a group
      step_limit[i] = block1_step ? LOCAL_W'(GROUP - (MEDIA_LANES - MARK_BITS) - i) :
          LOCAL_W'(GROUP - MEDIA_LANES - i);
      if (step_lanes.data_mask[i] && !wrap_step && (local_q >= $signed(step_limit[i]))) begin
        step_lanes.straddle = 1'b1;
      end
      if (step_lanes.data_mask[i] && !wrap_step && (local_q == $signed(step_limit[i] - 1'b1))) begin
        step_lanes.group_end = 1'b1;
      end
    end
  end

  // The first beat starts at most 23 entries into group 0
  always_comb begin
    first_lanes = '0;
    for (int i = 0; i < MEDIA_LANES; i++) begin
      first_sm1_index[i] = MARK_INDEX_W'(data_start - STREAM_W'(i + 1));
      first_lanes.data_mask[i] = (data_start <= STREAM_W'(i));
      first_lanes.mark_mask[i] = (data_start > STREAM_W'(i)) &&
          (data_start <= STREAM_W'(i + MARK_BITS));
      first_lanes.mark_bit[i] = first_lanes.mark_mask[i] && SYNC_MARK1[first_sm1_index[i]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q     <= '0;
      word_q     <= '0;
      relative_q <= '0;
      local_q    <= '0;
      group_q    <= '0;
      block1_q   <= 1'b0;
      data_mask  <= '0;
      mark_mask  <= '0;
      mark_bit   <= '0;
      straddle   <= 1'b0;
      group_end  <= 1'b0;
    end else if (restart) begin
      beat_q                                                <= '0;
      word_q                                                <= '0;
      relative_q                                            <= -POSITION_W'(data_start);
      local_q                                               <= -LOCAL_W'(data_start);
      group_q                                               <= '0;
      block1_q                                              <= 1'b0;
      {data_mask, mark_mask, mark_bit, straddle, group_end} <= first_lanes;
    end else if (advance) begin
      beat_q     <= beat_q + 1'b1;
      word_q     <= word_q + SAMPLE_WORD_W'(GLOBAL_WORDS);
      relative_q <= relative_q + POSITION_W'(MEDIA_LANES);
      block1_q   <= block1_q || block1_step;
      if (wrap_step) begin
        local_q <= local_wrapped;
        group_q <= group_q + 1'b1;
      end else begin
        local_q <= local_next;
      end
      {data_mask, mark_mask, mark_bit, straddle, group_end} <= step_lanes;
    end
  end

  assign word = word_q;
  assign beat_first = (beat_q == '0);
  assign beat_last = (beat_q == GLOBAL_BEAT_W'(BEATS - 1));
  assign group = group_q;
  assign local_index = local_q;

endmodule
