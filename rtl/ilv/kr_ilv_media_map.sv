// Stream-to-media position tracker for 16-wide detector beats.
// From the data start D0 it follows, beat by beat, which lanes carry media
// data and where they sit in the transposer groups, and which lanes carry a
// sync-mark bit. A beat never holds data of both blocks because SM2 is longer
// than a beat, so one block offset serves the whole beat.
module kr_ilv_media_map
  import kr_pkg::*;
  import kr_code_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        restart,
    input logic [15:0] data_start,
    input logic        advance,

    output logic        [       11:0] beat,
    output logic                      beat_first,
    output logic                      beat_last,
    output logic        [        2:0] group,
    output logic signed [       13:0] local_index,
    output logic        [2*LANES-1:0] data_mask,
    output logic        [2*LANES-1:0] mark_mask,
    output logic        [2*LANES-1:0] mark_bit
);

  localparam int unsigned MEDIA_LANES = 2 * LANES;
  localparam int unsigned GROUP = ILV_GROUP_ROWS * MEDIA_CIRCS;
  localparam int unsigned BEATS = SECTOR_BITS / MEDIA_LANES;
  localparam int signed SM2_FIRST = BLOCK0_BITS;
  localparam int signed BLOCK1_FIRST = BLOCK0_BITS + MARK_BITS;
  localparam int signed DATA_END = MEDIA_BITS + MARK_BITS;

  logic [11:0] beat_q;
  logic signed [17:0] relative_q;
  logic signed [13:0] local_q;
  logic [2:0] group_q;
  logic block1_q;

  logic block1_next;
  logic signed [13:0] local_step;
  logic signed [13:0] local_next;

  // The first beat whose last lane reaches block 1 steps the media index back by
  // the mark length
  assign block1_next = (relative_q + 18'sd31 >= 18'(BLOCK1_FIRST));
  assign local_step  = (block1_next && !block1_q) ? 14'sd16 - 14'(MARK_BITS) : 14'sd16;
  assign local_next  = local_q + local_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q     <= '0;
      relative_q <= '0;
      local_q    <= '0;
      group_q    <= '0;
      block1_q   <= 1'b0;
    end else if (restart) begin
      beat_q     <= '0;
      relative_q <= -18'(data_start);
      local_q    <= -14'(data_start);
      group_q    <= '0;
      block1_q   <= 1'b0;
    end else if (advance) begin
      beat_q     <= beat_q + 12'd1;
      relative_q <= relative_q + 18'sd16;
      block1_q   <= block1_next;
      if (local_next >= $signed(14'(GROUP))) begin
        local_q <= local_next - $signed(14'(GROUP));
        group_q <= group_q + 3'd1;
      end else begin
        local_q <= local_next;
      end
    end
  end

  // Lanes of the current beat
  always_comb begin
    for (int i = 0; i < MEDIA_LANES; i++) begin
      logic signed [17:0] position;
      logic [4:0] mark_index;
      position = relative_q + 18'(i);
      data_mask[i] = ((position >= 0) && (position < 18'(SM2_FIRST))) ||
          ((position >= 18'(BLOCK1_FIRST)) && (position < 18'(DATA_END)));
      mark_mask[i] = 1'b0;
      mark_bit[i] = 1'b0;
      mark_index = '0;
      if ((position >= -18'sd24) && (position < 0)) begin
        mark_mask[i] = 1'b1;
        mark_index   = 5'(-18'sd1 - position);
        mark_bit[i]  = SYNC_MARK1[mark_index];
      end else if ((position >= 18'(SM2_FIRST)) && (position < 18'(BLOCK1_FIRST))) begin
        mark_mask[i] = 1'b1;
        mark_index   = 5'(18'(BLOCK1_FIRST - 1) - position);
        mark_bit[i]  = SYNC_MARK2[mark_index];
      end
    end
  end

  assign beat = beat_q;
  assign beat_first = (beat_q == '0);
  assign beat_last = (beat_q == 12'(BEATS - 1));
  assign group = group_q;
  assign local_index = local_q;

endmodule
