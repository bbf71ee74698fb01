// Stream-to-media position tracker for 16-wide detector beats.
// From the data start D0 it follows, beat by beat, which lanes carry media
// data and where they sit in the transposer groups, and which lanes carry a
// sync-mark bit. A beat never holds data of both blocks because SM2 is longer
// than a beat, so one block offset serves the whole beat.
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

    output logic        [ SAMPLE_PAIR_W-1:0] beat,
    output logic                             beat_first,
    output logic                             beat_last,
    output logic        [       GROUP_W-1:0] group,
    output logic signed [       LOCAL_W-1:0] local_index,
    output logic        [DETECTOR_LANES-1:0] data_mask,
    output logic        [DETECTOR_LANES-1:0] mark_mask,
    output logic        [DETECTOR_LANES-1:0] mark_bit
);

  localparam int unsigned MEDIA_LANES = DETECTOR_LANES;
  localparam int unsigned GROUP = GROUP_ENTRIES;
  localparam int unsigned BEATS = SAMPLE_PAIRS;
  localparam int signed SM2_FIRST = BLOCK0_BITS;
  localparam int signed BLOCK1_FIRST = BLOCK0_BITS + MARK_BITS;
  localparam int signed DATA_END = MEDIA_BITS + MARK_BITS;
  localparam int signed NEXT_LAST_LANE = 2 * MEDIA_LANES - 1;

  logic [SAMPLE_PAIR_W-1:0] beat_q;
  logic signed [POSITION_W-1:0] relative_q;
  logic signed [LOCAL_W-1:0] local_q;
  logic [GROUP_W-1:0] group_q;
  logic block1_q;

  logic block1_next;
  logic signed [LOCAL_W-1:0] local_step;
  logic signed [LOCAL_W-1:0] local_next;

  // The first beat whose last lane reaches block 1 steps the media index back by
  // the mark length
  assign block1_next = (relative_q + POSITION_W'(NEXT_LAST_LANE) >= POSITION_W'(BLOCK1_FIRST));
  assign local_step  = (block1_next && !block1_q) ? LOCAL_W'(MEDIA_LANES) - LOCAL_W'(MARK_BITS) :
      LOCAL_W'(MEDIA_LANES);
  assign local_next = local_q + local_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q     <= '0;
      relative_q <= '0;
      local_q    <= '0;
      group_q    <= '0;
      block1_q   <= 1'b0;
    end else if (restart) begin
      beat_q     <= '0;
      relative_q <= -POSITION_W'(data_start);
      local_q    <= -LOCAL_W'(data_start);
      group_q    <= '0;
      block1_q   <= 1'b0;
    end else if (advance) begin
      beat_q     <= beat_q + 1'b1;
      relative_q <= relative_q + POSITION_W'(MEDIA_LANES);
      block1_q   <= block1_next;
      if (local_next >= $signed(LOCAL_W'(GROUP))) begin
        local_q <= local_next - $signed(LOCAL_W'(GROUP));
        group_q <= group_q + 1'b1;
      end else begin
        local_q <= local_next;
      end
    end
  end

  // Lanes of the current beat
  always_comb begin
    for (int i = 0; i < MEDIA_LANES; i++) begin
      logic signed [POSITION_W-1:0] position;
      logic [MARK_INDEX_W-1:0] mark_index;
      position = relative_q + POSITION_W'(i);
      data_mask[i] = ((position >= 0) && (position < POSITION_W'(SM2_FIRST))) ||
          ((position >= POSITION_W'(BLOCK1_FIRST)) && (position < POSITION_W'(DATA_END)));
      mark_mask[i] = 1'b0;
      mark_bit[i] = 1'b0;
      mark_index = '0;
      if ((position >= -$signed(POSITION_W'(MARK_BITS))) && (position < 0)) begin
        mark_mask[i] = 1'b1;
        mark_index   = MARK_INDEX_W'(-POSITION_W'(1) - position);
        mark_bit[i]  = SYNC_MARK1[mark_index];
      end else if ((position >= POSITION_W'(SM2_FIRST)) &&
                   (position < POSITION_W'(BLOCK1_FIRST))) begin
        mark_mask[i] = 1'b1;
        mark_index   = MARK_INDEX_W'(POSITION_W'(BLOCK1_FIRST - 1) - position);
        mark_bit[i]  = SYNC_MARK2[mark_index];
      end
    end
  end

  assign beat = beat_q;
  assign beat_first = (beat_q == '0);
  assign beat_last = (beat_q == SAMPLE_PAIR_W'(BEATS - 1));
  assign group = group_q;
  assign local_index = local_q;

endmodule
