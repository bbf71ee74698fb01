// Proof harness for the interleave and the interleave buffer's address functions
// The combinational part checks the package's interleave table and every
// address function of kr_ilv_pkg against the formulas of the interleave
// buffer specification: the media index (r, p) maps to one circulant bit,
// the sample, LLR and transposer addresses are one to one, the words of a
// detector beat, the 24 consecutive entries of a global beat, the rows of one
// column and the words of a decoder beat each sit in different banks, and the
// word side's row of a bank is the row whose entry that bank holds. The
// sequential part checks the 24-lane media map by induction: every data lane
// of a beat gets the group and group entry of its own media index, counted
// here from D0 independently.
module kr_ilv_map_proof
  import kr_pkg::*;
  import kr_code_pkg::*;
  import kr_ilv_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    // media map
    input logic                        restart,
    input logic [        STREAM_W-1:0] data_start,
    input logic                        advance,
    // two media indices, as row and column
    input logic [                 7:0] row_a,
    input logic [                 7:0] column_a,
    input logic [                 7:0] row_b,
    input logic [                 7:0] column_b,
    // two front-end words of a slot
    input logic [   SAMPLE_WORD_W-1:0] sample_a,
    input logic [   SAMPLE_WORD_W-1:0] sample_b,
    // a run of consecutive group entries, and a pair of its lanes
    input logic [                 2:0] run_group,
    input logic [         ENTRY_W-1:0] run_first,
    input logic [                 4:0] lane_a,
    input logic [                 4:0] lane_b,
    // two entries of a group
    input logic [         ENTRY_W-1:0] entry_a,
    input logic [         ENTRY_W-1:0] entry_b,
    // a column of a group and a transposer bank
    input logic [                 7:0] column,
    input logic [TRANSPOSE_BANK_W-1:0] bank,
    // two LLR words of a slot, as circulant and block
    input logic [          CIRC_W-1:0] circ_a,
    input logic [         BLOCK_W-1:0] block_a,
    input logic [          CIRC_W-1:0] circ_b,
    input logic [         BLOCK_W-1:0] block_b
);

  localparam int unsigned ROWS = ILV_ROWS;
  localparam int unsigned COLUMNS = MEDIA_CIRCS;
  localparam int unsigned GROUP = GROUP_ENTRIES;
  localparam int unsigned WORD_LANES = LLR_WORD_LANES;
  localparam int unsigned RUN_MAX = GLOBAL_LANES;
  localparam int unsigned RECORD_BITS = SAMPLE_WORDS * LANES;
  localparam int unsigned DATA_END = MEDIA_BITS + MARK_BITS;

  // Interleave of the sector format specification
  function automatic logic [7:0] circulant(input logic [7:0] p);
    return (p < 8'(SHORT_CIRC)) ? p : p + 8'd1;
  endfunction

  function automatic logic [7:0] offset(input logic [7:0] r, input logic [7:0] c);
    logic [10:0] sum;
    sum = 11'(r) + 11'd24 * 11'(ILV_SKEW[c]);
    return (sum >= 11'(CIRC_BITS)) ? 8'(sum - 11'(CIRC_BITS)) : 8'(sum);
  endfunction

  // Bijection, and the word of a group column
  logic [7:0] media_circ_a;
  logic [7:0] media_circ_b;
  logic [7:0] offset_a;
  logic [7:0] offset_b;

  assign media_circ_a = circulant(column_a);
  assign media_circ_b = circulant(column_b);
  assign offset_a = offset(row_a, media_circ_a);
  assign offset_b = offset(row_b, media_circ_b);

  always_comb begin
    if ((row_a < 8'(ROWS)) && (column_a < 8'(COLUMNS))) begin
      assert (media_circ_a < 8'(CODE_CIRCS) && media_circ_a != 8'(SHORT_CIRC));
      assert (8'(circ_column(CIRC_W'(media_circ_a))) == column_a);
      assert (offset_a < 8'(CIRC_BITS));
      assert (offset_a / 8'(WORD_LANES) ==
              8'((row_a / 8'(WORD_LANES) + 8'(ILV_SKEW[media_circ_a])) % 8));
      assert (offset_a % 8'(WORD_LANES) == row_a % 8'(WORD_LANES));
      if ((row_b < 8'(ROWS)) && (column_b < 8'(COLUMNS)) &&
          ((row_a != row_b) || (column_a != column_b))) begin
        assert ((media_circ_a != media_circ_b) || (offset_a != offset_b));
      end
    end
  end

  // Sample banks: word w at address w div 4 in bank w mod 4, so the two
  // words of an inline beat and the three of a global beat are apart
  always_comb begin
    if ((sample_a < SAMPLE_WORD_W'(SAMPLE_WORDS)) && (sample_b < SAMPLE_WORD_W'(SAMPLE_WORDS))) begin
      assert (int'(sample_bank(sample_a)) == int'(sample_a) % int'(SAMPLE_BANKS));
      assert (int'(sample_address(sample_a)) == int'(sample_a) / int'(SAMPLE_BANKS));
      assert (int'(sample_address(sample_a)) < int'(SAMPLE_DEPTH));
      if ((sample_a != sample_b) && (sample_bank(sample_a) == sample_bank(sample_b))) begin
        assert (sample_address(sample_a) != sample_address(sample_b));
      end
      if ((sample_a != sample_b) && (int'(sample_a) / 2 == int'(sample_b) / 2)) begin
        assert (sample_bank(sample_a) != sample_bank(sample_b));
        assert (sample_bank(sample_a) / 2 == sample_bank(sample_b) / 2);
      end
      if ((sample_a != sample_b) &&
          (int'(sample_a) / int'(GLOBAL_WORDS) == int'(sample_b) / int'(GLOBAL_WORDS))) begin
        assert (sample_bank(sample_a) != sample_bank(sample_b));
      end
    end
  end

  // Transposer: entry l at address l div 32 in bank l mod 32, one to one
  always_comb begin
    if ((entry_a < ENTRY_W'(GROUP)) && (entry_b < ENTRY_W'(GROUP))) begin
      assert (int'(transpose_bank(entry_a)) == int'(entry_a) % int'(TRANSPOSE_BANKS));
      assert (int'(transpose_address(entry_a)) == int'(entry_a) / int'(TRANSPOSE_BANKS));
      assert (int'(transpose_address(entry_a)) < int'(TRANSPOSE_DEPTH));
      if ((entry_a != entry_b) && (transpose_bank(entry_a) == transpose_bank(entry_b))) begin
        assert (transpose_address(entry_a) != transpose_address(entry_b));
      end
    end
  end

  // Media side: up to 24 consecutive entries of a group, the tail in the
  // other half, as the transposer selects them
  function automatic logic [TRANSPOSE_BANK_W:0] media_bank(input logic [2:0] g, input int l);
    logic half;
    int   entry;
    half  = g[0];
    entry = l;
    if (entry >= int'(GROUP)) begin
      half  = !half;
      entry = entry - int'(GROUP);
    end
    return {half, transpose_bank(ENTRY_W'(entry))};
  endfunction

  always_comb begin
    if ((run_first < ENTRY_W'(GROUP)) && (lane_a < 5'(RUN_MAX)) && (lane_b < 5'(RUN_MAX)) &&
        (lane_a != lane_b)) begin
      assert (media_bank(run_group, int'(run_first) + int'(lane_a)) !=
              media_bank(run_group, int'(run_first) + int'(lane_b)));
    end
  end

  // Word side: the 24 rows of one column lie in different banks, and the row
  // that the word side gives a bank is the row whose entry the bank holds
  always_comb begin
    logic [ENTRY_W-1:0] row_entry_a;
    logic [ENTRY_W-1:0] row_entry_b;
    logic [TRANSPOSE_BANK_W-1:0] bank_row;
    row_entry_a = ENTRY_W'(int'(lane_a) * int'(COLUMNS) + int'(column));
    row_entry_b = ENTRY_W'(int'(lane_b) * int'(COLUMNS) + int'(column));
    bank_row = transpose_row(bank, CIRC_W'(column));
    if ((column < 8'(COLUMNS)) && (lane_a < 5'(WORD_LANES))) begin
      assert (transpose_row(
          transpose_bank(row_entry_a), CIRC_W'(column)
      ) == TRANSPOSE_BANK_W'(lane_a));
      if ((lane_b < 5'(WORD_LANES)) && (lane_a != lane_b)) begin
        assert (transpose_bank(row_entry_a) != transpose_bank(row_entry_b));
      end
    end
    if ((column < 8'(COLUMNS)) && (bank_row < TRANSPOSE_BANK_W'(WORD_LANES))) begin
      assert (transpose_bank(ENTRY_W'(int'(bank_row) * int'(COLUMNS) + int'(column))) == bank);
    end
  end

  // LLR words: word (c, b) at address c div 2 in bank 2b + c mod 2, one to
  // one, so the 16 words of a decoder beat (circulants 2k and 2k + 1 of
  // every block) fall in distinct banks at address k
  always_comb begin
    if ((circ_a < CIRC_W'(CODE_CIRCS)) && (circ_b < CIRC_W'(CODE_CIRCS))) begin
      assert (int'(word_bank(circ_a, block_a)) == 2 * int'(block_a) + int'(circ_a) % 2);
      assert (int'(word_address(circ_a)) == int'(circ_a) / 2);
      assert (int'(word_address(circ_a)) < int'(LLR_DEPTH));
      if ((circ_a != circ_b) || (block_a != block_b)) begin
        assert ((word_bank(circ_a, block_a) != word_bank(circ_b, block_b)) ||
                (word_address(circ_a) != word_address(circ_b)));
      end
      if ((circ_a / 2 == circ_b / 2) && ((circ_a != circ_b) || (block_a != block_b))) begin
        assert (word_bank(circ_a, block_a) != word_bank(circ_b, block_b));
      end
    end
  end

  // Media map, driven as its readers do: a restart with a data start that
  // leaves the sector inside the record, and no advance past the last beat
  logic        [SAMPLE_WORD_W-1:0] word;
  logic                            beat_first;
  logic                            beat_last;
  logic        [      GROUP_W-1:0] group;
  logic signed [      LOCAL_W-1:0] local_index;
  logic        [ GLOBAL_LANES-1:0] data_mask;
  logic        [ GLOBAL_LANES-1:0] mark_mask;
  logic        [ GLOBAL_LANES-1:0] mark_bit;
  logic                            straddle;
  logic                            group_end;

  kr_ilv_media_map u_map (
      .clk        (clk),
      .rst_n      (rst_n),
      .restart    (restart),
      .data_start (data_start),
      .advance    (advance),
      .word       (word),
      .beat_first (beat_first),
      .beat_last  (beat_last),
      .group      (group),
      .local_index(local_index),
      .data_mask  (data_mask),
      .mark_mask  (mark_mask),
      .mark_bit   (mark_bit),
      .straddle   (straddle),
      .group_end  (group_end)
  );

  // Reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_n == !first_q);
    if (restart) begin
      assume (data_start <= STREAM_W'(RECORD_BITS - DATA_END));
    end
    if (advance && !restart) begin
      assume (!beat_last);
    end
  end

  // Our own count: the stream bit of lane 0, and the data start
  logic started_q;
  logic [STREAM_W-1:0] start_q;
  logic [GLOBAL_BEAT_W-1:0] beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      start_q   <= '0;
      beats_q   <= '0;
    end else if (restart) begin
      started_q <= 1'b1;
      start_q   <= data_start;
      beats_q   <= '0;
    end else if (advance) begin
      beats_q <= beats_q + 1'b1;
    end
  end

  // A data lane past the group's end, or on its last entry
  logic lanes_straddle;
  logic lanes_group_end;

  always_comb begin
    lanes_straddle  = 1'b0;
    lanes_group_end = 1'b0;
    for (int i = 0; i < GLOBAL_LANES; i++) begin
      if (data_mask[i] && (int'(local_index) + i >= int'(GROUP))) begin
        lanes_straddle = 1'b1;
      end
      if (data_mask[i] && (int'(local_index) + i == int'(GROUP) - 1)) begin
        lanes_group_end = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n && started_q) begin
      assert (int'(word) == int'(beats_q) * int'(GLOBAL_WORDS));
      assert (beats_q < GLOBAL_BEAT_W'(GLOBAL_BEATS));
      assert (u_map.beat_q == beats_q);
      assert (beat_first == (beats_q == '0));
      assert (beat_last == (beats_q == GLOBAL_BEAT_W'(GLOBAL_BEATS - 1)));
      assert (start_q <= STREAM_W'(RECORD_BITS - DATA_END));
      assert (int'(u_map.relative_q) == int'(beats_q) * int'(GLOBAL_LANES) - int'(start_q));
      assert (u_map.block1_q == (int'(u_map.relative_q) + int'(GLOBAL_LANES) - 1 >=
                                 int'(BLOCK0_BITS + MARK_BITS)));
      assert ((int'(u_map.relative_q) - (u_map.block1_q ? int'(MARK_BITS) : 0) - int'(local_index) ==
               int'(group) * int'(GROUP)) ||
              (int'(u_map.relative_q) - (u_map.block1_q ? int'(MARK_BITS) : 0) - int'(local_index) ==
               (int'(group) + 8) * int'(GROUP)));
      assert ((local_index >= 0) || (group == '0));
      assert ((local_index >= -$signed(
          LOCAL_W'(RECORD_BITS - DATA_END)
      )) && (local_index < $signed(
          LOCAL_W'(GROUP)
      )));
      assert (straddle == lanes_straddle);
      assert (group_end == lanes_group_end);
      for (int i = 0; i < GLOBAL_LANES; i++) begin
        int stream;
        int media;
        stream = int'(beats_q) * int'(GLOBAL_LANES) + i;
        media  = stream - int'(start_q);
        if (media >= int'(BLOCK0_BITS)) begin
          media = media - int'(MARK_BITS);
        end
        if (data_mask[i]) begin
          assert (media >= 0 && media < int'(MEDIA_BITS));
          assert (int'(group) * int'(GROUP) + int'(local_index) + i == media);
        end else begin
          assert (media < 0 || media >= int'(MEDIA_BITS) ||
                  (stream - int'(start_q) >= int'(BLOCK0_BITS) &&
                   stream - int'(start_q) < int'(BLOCK0_BITS + MARK_BITS)));
        end
      end
    end
  end

endmodule
