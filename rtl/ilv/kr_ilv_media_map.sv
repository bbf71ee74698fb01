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

  logic signed [POSITION_W-1:0] relative_d;
  logic signed [LOCAL_W-1:0] local_d;
  logic [GROUP_W-1:0] group_d;
  logic block1_d;
  logic block1_next;
  logic signed [LOCAL_W-1:0] local_step;
  logic signed [LOCAL_W-1:0] local_next;

  // The first beat whose last lane reaches block 1 steps the media index back by
  // the mark length
  assign block1_next = (relative_q + POSITION_W'(NEXT_LAST_LANE) >= POSITION_W'(BLOCK1_FIRST));
  assign local_step  = (block1_next && !block1_q) ? LOCAL_W'(MEDIA_LANES) - LOCAL_W'(MARK_BITS) :
      LOCAL_W'(MEDIA_LANES);
  assign local_next = local_q + local_step;

  // Next position
  always_comb begin
    relative_d = relative_q;
    local_d    = local_q;
    group_d    = group_q;
    block1_d   = block1_q;
    if (restart) begin
      relative_d = -POSITION_W'(data_start);
      local_d    = -LOCAL_W'(data_start);
      group_d    = '0;
      block1_d   = 1'b0;
    end else if (advance) begin
      relative_d = relative_q + POSITION_W'(MEDIA_LANES);
      block1_d   = block1_next;
      if (local_next >= $signed(LOCAL_W'(GROUP))) begin
        local_d = local_next - $signed(LOCAL_W'(GROUP));
        group_d = group_q + 1'b1;
      end else begin
        local_d = local_next;
      end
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
    end else begin
      relative_q <= relative_d;
      local_q    <= local_d;
      group_q    <= group_d;
      block1_q   <= block1_d;
      if (restart) begin
        beat_q <= '0;
        word_q <= '0;
      end else if (advance) begin
        beat_q <= beat_q + 1'b1;
        word_q <= word_q + SAMPLE_WORD_W'(GLOBAL_WORDS);
      end
    end
  end

  // Lanes of the next beat, registered so that the handshakes that use them
  // start from flops
  logic [MEDIA_LANES-1:0] data_mask_d;
  logic [MEDIA_LANES-1:0] mark_mask_d;
  logic [MEDIA_LANES-1:0] mark_bit_d;
  logic straddle_d;
  logic group_end_d;

  always_comb begin
    straddle_d  = 1'b0;
    group_end_d = 1'b0;
    for (int i = 0; i < MEDIA_LANES; i++) begin
      logic signed [POSITION_W-1:0] position;
      logic [MARK_INDEX_W-1:0] mark_index;
      position = relative_d + POSITION_W'(i);
      data_mask_d[i] = ((position >= 0) && (position < POSITION_W'(SM2_FIRST))) ||
          ((position >= POSITION_W'(BLOCK1_FIRST)) && (position < POSITION_W'(DATA_END)));
      mark_mask_d[i] = 1'b0;
      mark_bit_d[i] = 1'b0;
      mark_index = '0;
      if ((position >= -$signed(POSITION_W'(MARK_BITS))) && (position < 0)) begin
        mark_mask_d[i] = 1'b1;
        mark_index     = MARK_INDEX_W'(-POSITION_W'(1) - position);
        mark_bit_d[i]  = SYNC_MARK1[mark_index];
      end else if ((position >= POSITION_W'(SM2_FIRST)) &&
                   (position < POSITION_W'(BLOCK1_FIRST))) begin
        mark_mask_d[i] = 1'b1;
        mark_index     = MARK_INDEX_W'(POSITION_W'(BLOCK1_FIRST - 1) - position);
        mark_bit_d[i]  = SYNC_MARK2[mark_index];
      end
      if (data_mask_d[i] && (local_d + LOCAL_W'(i) >= $signed(LOCAL_W'(GROUP)))) begin
        straddle_d = 1'b1;
      end
      if (data_mask_d[i] && (local_d + LOCAL_W'(i) == $signed(LOCAL_W'(GROUP - 1)))) begin
        group_end_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_mask <= '0;
      mark_mask <= '0;
      mark_bit  <= '0;
      straddle  <= 1'b0;
      group_end <= 1'b0;
    end else begin
      data_mask <= data_mask_d;
      mark_mask <= mark_mask_d;
      mark_bit  <= mark_bit_d;
      straddle  <= straddle_d;
      group_end <= group_end_d;
    end
  end

  assign word = word_q;
  assign beat_first = (beat_q == '0);
  assign beat_last = (beat_q == GLOBAL_BEAT_W'(BEATS - 1));
  assign group = group_q;
  assign local_index = local_q;

endmodule
