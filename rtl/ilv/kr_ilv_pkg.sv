// Widths, sizes and latencies shared by the interleave buffer's modules
package kr_ilv_pkg;
  import kr_pkg::*;

  // Stream positions
  localparam int unsigned STREAM_W = 16;
  localparam int unsigned POSITION_W = STREAM_W + 2;
  localparam int unsigned SAMPLE_WORDS = RECORD_WORDS;
  localparam int unsigned SAMPLE_WORD_W = $clog2(SAMPLE_WORDS);
  localparam int unsigned SAMPLE_PAIRS = SAMPLE_WORDS / 2;
  localparam int unsigned SAMPLE_PAIR_W = $clog2(SAMPLE_PAIRS);
  localparam int unsigned DETECTOR_LANES = 2 * LANES;
  localparam int unsigned FRAMED_BEATS = MEDIA_BITS / LANES;
  localparam int unsigned FRAMED_BEAT_W = $clog2(FRAMED_BEATS);
  localparam int unsigned MARK_INDEX_W = $clog2(MARK_BITS);

  // Circulant words and transposer groups. The local index of an entry in
  // its group is signed, because a detector beat can start before the data.
  localparam int unsigned CIRC_W = $clog2(CODE_CIRCS);
  localparam int unsigned BLOCK_W = $clog2(LLR_BLOCKS);
  localparam int unsigned LLR_BANKS = 2 * LLR_BLOCKS;
  localparam int unsigned LLR_BANK_W = $clog2(LLR_BANKS);
  localparam int unsigned GROUP_ENTRIES = ILV_GROUP_ROWS * MEDIA_CIRCS;
  localparam int unsigned GROUPS = ILV_ROWS / ILV_GROUP_ROWS;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned LOCAL_W = $clog2(GROUP_ENTRIES) + 1;
  localparam int unsigned HALVES = 2;
  localparam int unsigned TRANSPOSE_BANKS = 32;

  // Transposer read data follows its access by this many cycles
  localparam int unsigned TRANSPOSE_LATENCY = 3;

endpackage
