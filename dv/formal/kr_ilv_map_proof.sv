// Proof harness for the interleave and the interleave buffer's bank maps
// The combinational part checks the package's interleave table: the media
// index (r, p) of row r and column p maps to one circulant bit (c, o), two
// indices never share one, and the word of a transposer group column is the
// word that holds that bit. It also checks that the entries the detector side
// writes in one cycle (8, 16 or 24 consecutive media indices) and the rows of
// one column each sit in a different transposer bank, and that a decoder beat
// of two circulants reads each of the 16 LLR banks once. The sequential part
// checks the media map by induction: every data lane of a beat gets the group
// and group entry of its own media index, counted here from D0 independently.
module kr_ilv_map_proof
  import kr_pkg::*;
  import kr_code_pkg::*;
  import kr_ilv_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    // media map
    input logic                      restart,
    input logic [      STREAM_W-1:0] data_start,
    input logic                      advance,
    // two media indices, as row and column
    input logic [               7:0] row_a,
    input logic [               7:0] column_a,
    input logic [               7:0] row_b,
    input logic [               7:0] column_b,
    // a run of consecutive group entries, and a pair of its lanes
    input logic [               2:0] run_group,
    input logic [LOCAL_W-1:0]        run_first,
    input logic [               4:0] lane_a,
    input logic [               4:0] lane_b,
    // a column of a group and a pair of its rows
    input logic [               7:0] column,
    // a decoder beat and two of its words
    input logic [               6:0] dec_beat,
    input logic [               3:0] word_a,
    input logic [               3:0] word_b
);

  localparam int unsigned ROWS = ILV_ROWS;
  localparam int unsigned COLUMNS = MEDIA_CIRCS;
  localparam int unsigned GROUP = GROUP_ENTRIES;
  localparam int unsigned WORD_LANES = LLR_WORD_LANES;
  localparam int unsigned RUN_MAX = 3 * LANES;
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

  // Transposer bank of entry l of group g: half and bank
  function automatic logic [5:0] transposer_bank(input logic [2:0] g, input int l);
    logic half;
    int   entry;
    half  = g[0];
    entry = l;
    if (entry >= int'(GROUP)) begin
      half  = !half;
      entry = entry - int'(GROUP);
    end
    return {half, 5'(entry % TRANSPOSE_BANKS)};
  endfunction

  // Bijection, and the word of a group column
  logic [7:0] circ_a;
  logic [7:0] circ_b;
  logic [7:0] offset_a;
  logic [7:0] offset_b;

  assign circ_a   = circulant(column_a);
  assign circ_b   = circulant(column_b);
  assign offset_a = offset(row_a, circ_a);
  assign offset_b = offset(row_b, circ_b);

  always_comb begin
    if ((row_a < 8'(ROWS)) && (column_a < 8'(COLUMNS))) begin
      assert (circ_a < 8'(CODE_CIRCS) && circ_a != 8'(SHORT_CIRC));
      assert (offset_a < 8'(CIRC_BITS));
      assert (offset_a / 8'(WORD_LANES) == 8'((row_a / 8'(WORD_LANES) + 8'(ILV_SKEW[circ_a])) % 8));
      assert (offset_a % 8'(WORD_LANES) == row_a % 8'(WORD_LANES));
      if ((row_b < 8'(ROWS)) && (column_b < 8'(COLUMNS)) &&
          ((row_a != row_b) || (column_a != column_b))) begin
        assert ((circ_a != circ_b) || (offset_a != offset_b));
      end
    end
  end

  // Detector side: up to 24 consecutive entries of a group, the tail
  // possibly in the next group
  always_comb begin
    if ((run_first >= 0) && (run_first < $signed(LOCAL_W'(GROUP))) && (lane_a < 5'(RUN_MAX)) &&
        (lane_b < 5'(RUN_MAX)) && (lane_a != lane_b)) begin
      assert (transposer_bank(run_group, int'(run_first) + int'(lane_a)) !=
              transposer_bank(run_group, int'(run_first) + int'(lane_b)));
    end
  end

  // Word side: the 24 rows of one column
  always_comb begin
    if ((column < 8'(COLUMNS)) && (lane_a < 5'(WORD_LANES)) && (lane_b < 5'(WORD_LANES)) &&
        (lane_a != lane_b)) begin
      assert (transposer_bank(3'd0, int'(lane_a) * int'(COLUMNS) + int'(column)) !=
              transposer_bank(3'd0, int'(lane_b) * int'(COLUMNS) + int'(column)));
    end
  end

  // Decoder beat k at two circulants a cycle: word w is circulant 2k + w[0]
  // of block w[3:1], in bank (block, circulant mod 2) at address circulant div 2
  always_comb begin
    logic [7:0] dec_circ_a;
    logic [7:0] dec_circ_b;
    dec_circ_a = 8'(2 * dec_beat) + 8'(word_a[0]);
    dec_circ_b = 8'(2 * dec_beat) + 8'(word_b[0]);
    if ((dec_beat < 7'(CODE_CIRCS / 2)) && (word_a != word_b)) begin
      assert ({word_a[3:1], dec_circ_a[0]} != {word_b[3:1], dec_circ_b[0]});
      assert (dec_circ_a[7:1] == dec_beat && dec_circ_b[7:1] == dec_beat);
    end
  end

  // Media map, driven as its readers do: a restart with a data start that
  // leaves the sector inside the record, and no advance past the last beat
  logic [ SAMPLE_PAIR_W-1:0] beat;
  logic                      beat_first;
  logic                      beat_last;
  logic [       GROUP_W-1:0] group;
  logic signed [LOCAL_W-1:0] local_index;
  logic [DETECTOR_LANES-1:0] data_mask;
  logic [DETECTOR_LANES-1:0] mark_mask;
  logic [DETECTOR_LANES-1:0] mark_bit;

  kr_ilv_media_map u_map (
      .clk        (clk),
      .rst_n      (rst_n),
      .restart    (restart),
      .data_start (data_start),
      .advance    (advance),
      .beat       (beat),
      .beat_first (beat_first),
      .beat_last  (beat_last),
      .group      (group),
      .local_index(local_index),
      .data_mask  (data_mask),
      .mark_mask  (mark_mask),
      .mark_bit   (mark_bit)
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
  logic [SAMPLE_PAIR_W-1:0] beats_q;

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

  always_comb begin
    if (rst_n && started_q) begin
      assert (beat == beats_q);
      assert (beats_q < SAMPLE_PAIR_W'(SAMPLE_PAIRS));
      assert (start_q <= STREAM_W'(RECORD_BITS - DATA_END));
      assert (int'(u_map.relative_q) == int'(beats_q) * int'(DETECTOR_LANES) - int'(start_q));
      assert (u_map.block1_q == (int'(u_map.relative_q) + int'(DETECTOR_LANES) - 1 >=
                                 int'(BLOCK0_BITS + MARK_BITS)));
      assert ((int'(u_map.relative_q) - (u_map.block1_q ? int'(MARK_BITS) : 0) - int'(local_index) ==
               int'(group) * int'(GROUP)) ||
              (int'(u_map.relative_q) - (u_map.block1_q ? int'(MARK_BITS) : 0) - int'(local_index) ==
               (int'(group) + 8) * int'(GROUP)));
      assert ((local_index >= 0) || (group == '0));
      assert ((local_index >= -$signed(LOCAL_W'(RECORD_BITS - DATA_END))) &&
              (local_index < $signed(LOCAL_W'(GROUP))));
      for (int i = 0; i < DETECTOR_LANES; i++) begin
        int stream;
        int media;
        stream = int'(beats_q) * int'(DETECTOR_LANES) + i;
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
