// Widths, sizes and address functions shared by the interleave buffer's modules
package kr_ilv_pkg;
  import kr_pkg::*;

  // Stream positions
  localparam int unsigned STREAM_W = 16;
  localparam int unsigned POSITION_W = STREAM_W + 2;
  localparam int unsigned SAMPLE_WORDS = RECORD_WORDS;
  localparam int unsigned SAMPLE_WORD_W = $clog2(SAMPLE_WORDS);
  localparam int unsigned SAMPLE_PAIRS = SAMPLE_WORDS / 2;
  localparam int unsigned SAMPLE_PAIR_W = $clog2(SAMPLE_PAIRS);
  localparam int unsigned SAMPLE_BANKS = 4;
  localparam int unsigned SAMPLE_BANK_W = $clog2(SAMPLE_BANKS);
  localparam int unsigned SAMPLE_DEPTH = (SAMPLE_WORDS + SAMPLE_BANKS - 1) / SAMPLE_BANKS;
  localparam int unsigned SAMPLE_ADDR_W = $clog2(SAMPLE_DEPTH);
  localparam int unsigned MAP_BANKS = 2;
  localparam int unsigned MAP_DEPTH = (SAMPLE_WORDS + 1) / 2;
  localparam int unsigned MAP_ADDR_W = $clog2(MAP_DEPTH);
  localparam int unsigned DETECTOR_LANES = 2 * LANES;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned BLOCK0_BEATS = BLOCK0_BITS / LANES;
  localparam int unsigned FRAMED_BEATS = MEDIA_BITS / LANES;
  localparam int unsigned FRAMED_BEAT_W = $clog2(FRAMED_BEATS);
  localparam int unsigned MARK_INDEX_W = $clog2(MARK_BITS);

  // Global bank beats of three front-end words. The last beat holds the
  // record's last two words and a padding word.
  localparam int unsigned GLOBAL_WORDS = GLOBAL_LANES / LANES;
  localparam int unsigned GLOBAL_BEATS = (SAMPLE_WORDS + GLOBAL_WORDS - 1) / GLOBAL_WORDS;
  localparam int unsigned GLOBAL_BEAT_W = $clog2(GLOBAL_BEATS);

  // Circulant words and transposer groups. The local index of an entry in
  // its group is signed, because a detector beat can start before the data.
  localparam int unsigned CIRC_W = $clog2(CODE_CIRCS);
  localparam int unsigned BLOCK_W = $clog2(LLR_BLOCKS);
  localparam int unsigned LLR_BANKS = 2 * LLR_BLOCKS;
  localparam int unsigned LLR_BANK_W = $clog2(LLR_BANKS);
  localparam int unsigned LLR_DEPTH = CODE_CIRCS / 2;
  localparam int unsigned LLR_ADDR_W = $clog2(LLR_DEPTH);
  localparam int unsigned GROUP_ENTRIES = ILV_GROUP_ROWS * MEDIA_CIRCS;
  localparam int unsigned GROUPS = ILV_ROWS / ILV_GROUP_ROWS;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned LOCAL_W = $clog2(GROUP_ENTRIES) + 1;
  localparam int unsigned HALVES = 2;
  localparam int unsigned TRANSPOSE_BANKS = 32;
  localparam int unsigned TRANSPOSE_BANK_W = $clog2(TRANSPOSE_BANKS);
  localparam int unsigned TRANSPOSE_DEPTH = (GROUP_ENTRIES + TRANSPOSE_BANKS - 1) / TRANSPOSE_BANKS;
  localparam int unsigned TRANSPOSE_ADDR_W = $clog2(TRANSPOSE_DEPTH);
  localparam int unsigned ENTRY_W = $clog2(GROUP_ENTRIES);

  // Transposer read data follows its access by this many cycles
  localparam int unsigned TRANSPOSE_LATENCY = 3;

  // Address functions. They take whole indices and use only some of their
  // bits, which lint would report.
  // verilator lint_off UNUSEDSIGNAL

  // Front-end word w of a slot
  function automatic logic [SAMPLE_BANK_W-1:0] sample_bank(input logic [SAMPLE_WORD_W-1:0] word);
    return word[SAMPLE_BANK_W-1:0];
  endfunction

  function automatic logic [SAMPLE_ADDR_W-1:0] sample_address(input logic [SAMPLE_WORD_W-1:0] word);
    return SAMPLE_ADDR_W'(word >> SAMPLE_BANK_W);
  endfunction

  // Media column of circulant c. The shortened circulant has none, and the
  // columns above it are one lower than their circulants.
  function automatic logic [CIRC_W-1:0] circ_column(input logic [CIRC_W-1:0] circ);
    return (circ < CIRC_W'(SHORT_CIRC)) ? circ : circ - 1'b1;
  endfunction

  // LLR word (c, b) of a slot: bank 2b + c mod 2, address c div 2
  function automatic logic [LLR_BANK_W-1:0] word_bank(input logic [CIRC_W-1:0] circ,
                                                      input logic [BLOCK_W-1:0] block);
    return {block, circ[0]};
  endfunction

  function automatic logic [LLR_ADDR_W-1:0] word_address(input logic [CIRC_W-1:0] circ);
    return LLR_ADDR_W'(circ >> 1);
  endfunction

  // Entry l of a transposer group: bank l mod 32, address l div 32
  function automatic logic [TRANSPOSE_BANK_W-1:0] transpose_bank(input logic [ENTRY_W-1:0] entry);
    return entry[TRANSPOSE_BANK_W-1:0];
  endfunction

  function automatic logic [TRANSPOSE_ADDR_W-1:0] transpose_address(
      input logic [ENTRY_W-1:0] entry);
    return TRANSPOSE_ADDR_W'(entry >> TRANSPOSE_BANK_W);
  endfunction

  // Row of column p held by transposer bank k, 11 (k - p) mod 32, where 11 is
  // the inverse of 195 modulo 32. Rows 24 to 31 do not exist.
  function automatic logic [TRANSPOSE_BANK_W-1:0] transpose_row(
      input logic [TRANSPOSE_BANK_W-1:0] bank, input logic [CIRC_W-1:0] column);
    return TRANSPOSE_BANK_W'(TRANSPOSE_BANK_W'(11) * (bank - column[TRANSPOSE_BANK_W-1:0]));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
