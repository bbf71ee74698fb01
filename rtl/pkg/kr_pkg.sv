// Shared widths, sector format, host formats, register map and codec functions
package kr_pkg;

  // Units are also linted alone, where most of these parameters are unused
  // verilator lint_off UNUSEDPARAM

  // Channel ports
  localparam int unsigned LANES = 8;
  localparam int unsigned ADC_W = 7;
  localparam int unsigned PI_W = 7;
  localparam int unsigned PRECOMP_W = 3;
  localparam int unsigned EQ_W = 8;

  // Block parameter ranges
  localparam int unsigned LLR_W_MIN = 5;
  localparam int unsigned LLR_W_MAX = 7;
  localparam int unsigned FIR_TAPS_MIN = 8;
  localparam int unsigned FIR_TAPS_MAX = 16;
  localparam int unsigned DET_CORES_MIN = 6;
  localparam int unsigned DET_CORES_MAX = 12;
  localparam int unsigned GLOBAL_CORES_MIN = 6;
  localparam int unsigned GLOBAL_CORES_MAX = 24;

  // Host side
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned AXIS_W = 128;
  localparam int unsigned AXIS_BYTES = AXIS_W / 8;

  // Sector payload
  localparam int unsigned USER_BYTES = 4096;
  localparam int unsigned USER_BEATS = USER_BYTES / AXIS_BYTES;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned TAG_W = 32;
  localparam int unsigned PAYLOAD_BITS = USER_BYTES * 8 + CRC_W + TAG_W;

  // Code geometry
  localparam int unsigned CIRC_BITS = 192;
  localparam int unsigned PAYLOAD_CIRCS = PAYLOAD_BITS / CIRC_BITS;
  localparam int unsigned SHORT_CIRC = PAYLOAD_CIRCS;
  localparam int unsigned INFO_CIRCS = PAYLOAD_CIRCS + 1;
  localparam int unsigned PARITY_CIRCS = 24;
  localparam int unsigned CODE_CIRCS = INFO_CIRCS + PARITY_CIRCS;
  localparam int unsigned MEDIA_CIRCS = CODE_CIRCS - 1;
  localparam int unsigned MEDIA_BITS = MEDIA_CIRCS * CIRC_BITS;
  localparam int unsigned ILV_ROWS = MEDIA_BITS / MEDIA_CIRCS;
  localparam int unsigned ILV_GROUP_ROWS = 24;
  localparam int unsigned LLR_WORD_LANES = 24;
  localparam int unsigned LLR_BLOCKS = CIRC_BITS / LLR_WORD_LANES;

  // Sector layout on the media, in bits from the first preamble bit
  localparam int unsigned PREAMBLE_BITS = 192;
  localparam int unsigned MARK_BITS = 24;
  localparam int unsigned BLOCK0_BITS = 1152;
  localparam int unsigned BLOCK1_BITS = MEDIA_BITS - BLOCK0_BITS;
  localparam int unsigned POSTAMBLE_BITS = 32;
  localparam int unsigned MARK1_START = PREAMBLE_BITS;
  localparam int unsigned BLOCK0_START = MARK1_START + MARK_BITS;
  localparam int unsigned MARK2_START = BLOCK0_START + BLOCK0_BITS;
  localparam int unsigned BLOCK1_START = MARK2_START + MARK_BITS;
  localparam int unsigned POSTAMBLE_START = BLOCK1_START + BLOCK1_BITS;
  localparam int unsigned SECTOR_BITS = POSTAMBLE_START + POSTAMBLE_BITS;
  localparam int unsigned SECTOR_CYCLES = SECTOR_BITS / LANES;
  localparam int unsigned FULL_RATE_CYCLES = 4736;
  // Read record. The read gate may rise up to READ_LEAD_MAX_BITS before the
  // first preamble bit, and SM1 may be found up to the search half-width
  // late, so a slot's sample region and the capture buffer hold this many
  // bits from the gate.
  localparam int unsigned READ_LEAD_MAX_BITS = 64;
  localparam int unsigned SM1_SEARCH_BITS = 16;
  localparam int unsigned RECORD_BITS = READ_LEAD_MAX_BITS + SM1_SEARCH_BITS + SECTOR_BITS;
  localparam int unsigned RECORD_WORDS = (RECORD_BITS + LANES - 1) / LANES;
  localparam logic [3:0] PREAMBLE_PATTERN = 4'b0011;

  // Write timing: first NRZ bit on the port this many cycles after the
  // first clock edge that samples the write gate high
  localparam int unsigned WRITE_LATENCY = 6;
  // Phase interpolator: cycles from the edge that samples a code to the edge
  // that launches the word it moves. The channel core stays in reset this
  // many cycles plus two after the raw reset is released, so the short cycle
  // that the PI takes after the reset's code jump falls inside the reset.
  localparam int unsigned PI_CODE_LATENCY = 6;
  localparam int unsigned CH_RESET_HOLD = PI_CODE_LATENCY + 2;
  // Timing loop decisions: cycles from an equalized word to its decisions,
  // one word of look-ahead, a cycle of branch metrics and the 12 stages of the
  // Viterbi window
  localparam int unsigned VITERBI_LATENCY = 14;

  // Scrambler
  localparam int unsigned LFSR_W = 32;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 32'h8020_0003;
  localparam logic [31:0] SEED_ADD = 32'h9E37_79B9;
  localparam logic [31:0] SEED_ZERO_SUBSTITUTE = 32'h5A5A_C3C3;

  // Queues and buffers
  localparam int unsigned CMD_QUEUE_DEPTH = 16;
  localparam int unsigned CMD_TAG_W = $clog2(CMD_QUEUE_DEPTH);
  localparam int unsigned SLOTS = 4;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned RESULT_BUFFERS = 6;
  localparam int unsigned RBUF_W = $clog2(RESULT_BUFFERS);
  localparam int unsigned ZONES = 8;
  localparam int unsigned ZONE_W = $clog2(ZONES);
  localparam int unsigned EPOCH_W = 2;
  // The global detector bank takes three media words a beat, and two decoders
  // share the slots
  localparam int unsigned GLOBAL_LANES = 3 * LANES;
  localparam int unsigned DECODERS = 2;
  localparam int unsigned DECODER_W = $clog2(DECODERS);
  // Two global passes may be in flight, one filling while the other drains
  localparam int unsigned GLOBAL_PASSES = 2;
  localparam int unsigned GLOBAL_PASS_W = $clog2(GLOBAL_PASSES);
  localparam int unsigned GLOBAL_ITERS_MAX = 3;
  localparam int unsigned LOCAL_ITERS_MAX = 4;

  // Command opcodes
  typedef enum logic [3:0] {
    OP_READ     = 4'h1,
    OP_WRITE    = 4'h2,
    OP_REDECODE = 4'h3
  } opcode_e;

  // Completion status codes
  typedef enum logic [3:0] {
    ST_OK             = 4'h0,
    ST_DECODE_FAIL    = 4'h1,
    ST_CRC_FAIL       = 4'h2,
    ST_TAG_MISMATCH   = 4'h3,
    ST_SYNC_LOST      = 4'h4,
    ST_DEADLINE       = 4'h5,
    ST_WRITE_UNDERRUN = 4'h6,
    ST_WRITE_SHORT    = 4'h7,
    ST_BAD_COMMAND    = 4'h8,
    ST_FLUSHED        = 4'h9
  } status_e;

  // Mark used for framing
  typedef enum logic [1:0] {
    MARK_NONE = 2'd0,
    MARK_SM1  = 2'd1,
    MARK_SM2  = 2'd2
  } mark_e;

  // Descriptor beat, first beat of every command packet
  typedef struct packed {
    logic [47:0]       reserved_hi;
    logic [47:0]       lba;
    logic [15:0]       cmd_id;
    logic [4:0]        reserved_mid;
    logic [ZONE_W-1:0] zone;
    logic [2:0]        reserved_lo;
    logic              capture;
    opcode_e           opcode;
  } cmd_desc_t;

  // Status beat, first beat of every completion packet
  typedef struct packed {
    logic [15:0] reserved_hi;
    logic [47:0] lba;
    logic [15:0] reserved_mid;
    logic [15:0] erasures;
    mark_e       mark;
    logic [3:0]  local_iters;
    logic [1:0]  global_iters;
    status_e     status;
    opcode_e     opcode;
    logic [15:0] cmd_id;
  } cpl_status_t;

  // Zone profile, as held in the register file and in each active copy
  localparam int unsigned FIR_COEF_W = 10;
  localparam int unsigned TARGET_TAPS = 5;
  localparam int unsigned TARGET_W = 8;
  localparam int unsigned PRECOMP_ENTRIES = 16;

  // Windowed Viterbi of the timing loop. Metrics start equal in every window
  // and are wide enough for 24 branches of the largest distance, so they never
  // wrap and need no normalization.
  localparam int unsigned VITERBI_HISTORY = TARGET_TAPS - 1;
  localparam int unsigned VITERBI_STATES = 1 << VITERBI_HISTORY;
  localparam int unsigned VITERBI_HYPOTHESES = 1 << TARGET_TAPS;
  localparam int unsigned VITERBI_STEPS = 3 * LANES;
  localparam int unsigned VITERBI_STEPS_PER_STAGE = 2;
  localparam int unsigned VITERBI_STAGES = VITERBI_STEPS / VITERBI_STEPS_PER_STAGE;
  localparam int unsigned VITERBI_KEPT = VITERBI_HISTORY + LANES;
  localparam int unsigned VITERBI_IDEAL_MAX = TARGET_TAPS << (TARGET_W - 1);
  localparam int unsigned VITERBI_IDEAL_W = $clog2(VITERBI_IDEAL_MAX) + 1;
  localparam int unsigned VITERBI_DISTANCE_MAX = VITERBI_IDEAL_MAX + (1 << (EQ_W - 1));
  localparam int unsigned VITERBI_DISTANCE_W = $clog2(VITERBI_DISTANCE_MAX + 1);
  localparam int unsigned VITERBI_BRANCH_W = 2 * VITERBI_DISTANCE_W;
  localparam int unsigned VITERBI_BRANCH_MAX = VITERBI_DISTANCE_MAX * VITERBI_DISTANCE_MAX;
  localparam int unsigned VITERBI_PAIR_W = VITERBI_BRANCH_W + 1;
  localparam int unsigned VITERBI_METRIC_W = $clog2(VITERBI_STEPS * VITERBI_BRANCH_MAX + 1);

  // Nominal equalizer taps, generated by scripts/gen_fir_taps.py
  // Wiener taps for PW50/T 2.5 at 24 dB to the reset target, row
  // FIR_TAPS - FIR_TAPS_MIN, tap 0 last in each row
  // verilog_format: off
  localparam logic [FIR_TAPS_MAX-FIR_TAPS_MIN:0][FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0]
      FIR_NOMINAL_TAPS = {
    // 16 taps, delay 6, error -16.7 dB of the target power
    {10'h3FF, 10'h000, 10'h3FE, 10'h3FE, 10'h3FE, 10'h3D1, 10'h01F, 10'h094,
     10'h01F, 10'h3D1, 10'h3FE, 10'h3FE, 10'h3FE, 10'h3FF, 10'h3FF, 10'h3FF},
    // 15 taps, delay 5, error -16.7 dB of the target power
    {10'h000, 10'h3FF, 10'h000, 10'h3FE, 10'h3FE, 10'h3FE, 10'h3D1, 10'h01F,
     10'h094, 10'h01F, 10'h3D1, 10'h3FE, 10'h3FE, 10'h3FE, 10'h000, 10'h3FF},
    // 14 taps, delay 5, error -16.7 dB of the target power
    {10'h000, 10'h000, 10'h3FF, 10'h3FF, 10'h3FE, 10'h3FF, 10'h3D1, 10'h020,
     10'h094, 10'h01F, 10'h3D1, 10'h3FE, 10'h3FE, 10'h3FE, 10'h000, 10'h3FF},
    // 13 taps, delay 4, error -16.7 dB of the target power
    {10'h000, 10'h000, 10'h000, 10'h3FF, 10'h3FF, 10'h3FE, 10'h3FF, 10'h3D1,
     10'h020, 10'h094, 10'h020, 10'h3D1, 10'h3FF, 10'h3FE, 10'h3FF, 10'h3FF},
    // 12 taps, delay 4, error -16.7 dB of the target power
    {10'h000, 10'h000, 10'h000, 10'h000, 10'h3FE, 10'h3FF, 10'h3FF, 10'h3D1,
     10'h020, 10'h094, 10'h01F, 10'h3D1, 10'h3FF, 10'h3FE, 10'h3FF, 10'h3FF},
    // 11 taps, delay 3, error -16.7 dB of the target power
    {10'h000, 10'h000, 10'h000, 10'h000, 10'h000, 10'h3FE, 10'h3FF, 10'h3FF,
     10'h3D1, 10'h020, 10'h094, 10'h01F, 10'h3D2, 10'h3FE, 10'h3FF, 10'h3FE},
    // 10 taps, delay 3, error -16.7 dB of the target power
    {10'h000, 10'h000, 10'h000, 10'h000, 10'h000, 10'h000, 10'h3FD, 10'h000,
     10'h3D1, 10'h021, 10'h094, 10'h020, 10'h3D2, 10'h3FF, 10'h3FF, 10'h3FE},
    // 9 taps, delay 2, error -16.7 dB of the target power
    {10'h000, 10'h000, 10'h000, 10'h000, 10'h000, 10'h000, 10'h000, 10'h3FD,
     10'h000, 10'h3D1, 10'h021, 10'h094, 10'h021, 10'h3D1, 10'h000, 10'h3FD},
    // 8 taps, delay 2, error -16.6 dB of the target power
    {10'h000, 10'h000, 10'h000, 10'h000, 10'h000, 10'h000, 10'h000, 10'h000,
     10'h3FE, 10'h3D3, 10'h020, 10'h095, 10'h020, 10'h3D1, 10'h000, 10'h3FE}
  };
  // verilog_format: on
  // End of the generated taps

  typedef struct packed {
    logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] fir_tap;
    logic [TARGET_TAPS-1:0][TARGET_W-1:0] target;
    logic [11:0] agc_gain_init;
    logic [3:0] agc_shift;
    logic [6:0] agc_amplitude;
    logic [3:0] baseline_shift;
    logic [3:0] acq_kp_shift;
    logic [3:0] acq_ki_shift;
    logic [11:0] acq_bits;
    logic [7:0] acq_detect;
    logic [3:0] trk_kp_shift;
    logic [3:0] trk_ki_shift;
    logic [11:0] fallback_bits;
    logic [6:0] ta_threshold;
    logic [7:0] ta_guard_before;
    logic [7:0] ta_guard_after;
    logic [PRECOMP_ENTRIES-1:0][PRECOMP_W-1:0] precomp;
    logic [7:0] llr_scale;
    logic [1:0] global_iters;
    logic [2:0] local_iters;
    logic [2:0] deadline_pulses;
  } profile_t;

  // Register map, byte addresses
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_HOST_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CMD = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CPL = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_IN_DROP = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_OUT_CUT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] HOST_REGS_END = 12'h100;

  localparam logic [APB_ADDR_W-1:0] REG_CH_CTRL = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_CH_STATUS = 12'h104;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_STATUS = 12'h108;
  localparam logic [APB_ADDR_W-1:0] REG_DRIVE_KEY_LO = 12'h10C;
  localparam logic [APB_ADDR_W-1:0] REG_DRIVE_KEY_HI = 12'h110;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_GATE_IGNORED = 12'h114;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_FLUSHED = 12'h118;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_EPOCH_DROP = 12'h11C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_SECTORS = 12'h120;
  localparam logic [APB_ADDR_W-1:0] REG_ZONE_FREQ = 12'h140;
  localparam logic [APB_ADDR_W-1:0] REG_ZONE_FREQ_END = REG_ZONE_FREQ + APB_ADDR_W'(4 * ZONES);

  localparam logic [APB_ADDR_W-1:0] PROFILE_BASE = 12'h400;
  localparam int unsigned PROFILE_STRIDE = 'h80;
  localparam logic [6:0] PRF_FIR_TAP0 = 7'h00;
  localparam logic [6:0] PRF_TARGET = 7'h40;
  localparam logic [6:0] PRF_TARGET4 = 7'h44;
  localparam logic [6:0] PRF_AGC = 7'h48;
  localparam logic [6:0] PRF_BASELINE = 7'h4C;
  localparam logic [6:0] PRF_TIMING_ACQ = 7'h50;
  localparam logic [6:0] PRF_TIMING_TRK = 7'h54;
  localparam logic [6:0] PRF_ASPERITY = 7'h58;
  localparam logic [6:0] PRF_PRECOMP_LO = 7'h5C;
  localparam logic [6:0] PRF_PRECOMP_HI = 7'h60;
  localparam logic [6:0] PRF_LLR_SCALE = 7'h64;
  localparam logic [6:0] PRF_DECODE = 7'h68;

  localparam logic [APB_ADDR_W-1:0] ADAPT_BASE = 12'h800;

  localparam logic [31:0] BLOCK_ID = 32'h4B52_0100;

  // Host interrupt bits
  localparam int unsigned IRQ_CPL = 0;
  localparam int unsigned IRQ_CH_ERROR = 1;
  localparam int unsigned IRQ_CH_DOWN = 2;
  localparam int unsigned IRQ_OUT_CUT = 3;
  localparam int unsigned IRQ_IN_DROP = 4;
  localparam int unsigned IRQ_BITS = 5;

  // Channel error bits
  localparam int unsigned ERR_GATE_EMPTY = 0;
  localparam int unsigned ERR_GATE_TYPE = 1;
  localparam int unsigned ERR_GATE_CONFLICT = 2;
  localparam int unsigned ERR_OVERFLOW = 3;
  localparam int unsigned ERR_BAD_COMMAND = 4;
  localparam int unsigned ERR_WRITE_UNDERRUN = 5;
  localparam int unsigned ERR_WRITE_SHORT = 6;
  localparam int unsigned ERR_HALTED = 7;
  localparam int unsigned ERR_BITS = 8;

  // Channel register access, after the crossing
  typedef struct packed {
    logic [APB_ADDR_W-1:0] addr;
    logic                  write;
    logic [APB_DATA_W-1:0] wdata;
    logic [APB_STRB_W-1:0] strb;
  } reg_req_t;

  typedef struct packed {
    logic [APB_DATA_W-1:0] rdata;
    logic                  slverr;
  } reg_rsp_t;

  // Write formatter sector header
  typedef struct packed {
    logic [TAG_W-1:0]  lba_tag;
    logic [LFSR_W-1:0] seed;
  } wrf_hdr_t;

  // Receive start for one read or replay
  typedef struct packed {
    logic [CMD_TAG_W-1:0] tag;
    logic [SLOT_W-1:0]    slot;
    logic [ZONE_W-1:0]    zone;
    logic [47:0]          lba;
    logic [LFSR_W-1:0]    seed;
    logic                 capture;
    logic                 replay;
  } rx_cmd_t;

  // Timing loop frequency of a zone, as the loop integrator holds it, in
  // 1/4096 PI codes per cycle
  localparam int unsigned ZONE_FREQ_W = 18;
  localparam int unsigned ZONE_FREQ_KNOWN_BIT = 31;
  typedef struct packed {
    logic                   known;
    logic [ZONE_FREQ_W-1:0] value;
  } zone_freq_t;
  // Read completion from the scheduler
  typedef struct packed {
    logic [CMD_TAG_W-1:0] tag;
    status_e              status;
    logic [1:0]           global_iters;
    logic [3:0]           local_iters;
    mark_e                mark;
    logic [15:0]          erasures;
    logic [RBUF_W-1:0]    rbuf;
  } rd_cpl_t;

  // Seed derivation, split in two halves so each fits a pipeline stage
  function automatic logic [31:0] seed_mix_a(input logic [47:0] lba, input logic [63:0] key);
    logic [31:0] value;
    value = lba[31:0] ^ key[31:0];
    value = value + (key[63:32] ^ {16'h0000, lba[47:32]});
    return value;
  endfunction

  function automatic logic [31:0] seed_mix_b(input logic [31:0] mixed);
    logic [31:0] value;
    value = mixed ^ (mixed << 13);
    value = value ^ (value >> 17);
    value = value ^ (value << 5);
    value = value + SEED_ADD;
    return (value == 32'h0) ? SEED_ZERO_SUBSTITUTE : value;
  endfunction

  function automatic logic [31:0] seed_of(input logic [47:0] lba, input logic [63:0] key);
    return seed_mix_b(seed_mix_a(lba, key));
  endfunction

  // Scrambler state after one step; the output bit is state[31] before the step
  function automatic logic [LFSR_W-1:0] lfsr_step(input logic [LFSR_W-1:0] state);
    return {state[LFSR_W-2:0], ^(state & LFSR_TAPS)};
  endfunction

  // Ideal sample of a target for a bit pattern, bit m taken with tap m
  function automatic logic signed [VITERBI_IDEAL_W-1:0] target_ideal(
      input logic [TARGET_TAPS-1:0][TARGET_W-1:0] target, input logic [TARGET_TAPS-1:0] bits);
    logic signed [VITERBI_IDEAL_W-1:0] sum;
    sum = '0;
    for (int unsigned m = 0; m < TARGET_TAPS; m++) begin
      if (bits[m]) sum = sum + VITERBI_IDEAL_W'(signed'(target[m]));
      else sum = sum - VITERBI_IDEAL_W'(signed'(target[m]));
    end
    return sum;
  endfunction

  // Sample minus ideal, clipped to an equalized sample
  function automatic logic [EQ_W-1:0] slicer_error(input logic [EQ_W-1:0] sample,
                                                   input logic signed [VITERBI_IDEAL_W-1:0] ideal);
    logic signed [VITERBI_IDEAL_W:0] error;
    logic signed [VITERBI_IDEAL_W:0] high;
    logic signed [VITERBI_IDEAL_W:0] low;
    high  = (VITERBI_IDEAL_W + 1)'((1 <<< (EQ_W - 1)) - 1);
    low   = -high - (VITERBI_IDEAL_W + 1)'(1);
    error = (VITERBI_IDEAL_W + 1)'(signed'(sample)) - (VITERBI_IDEAL_W + 1)'(ideal);
    if (error > high) return high[EQ_W-1:0];
    if (error < low) return low[EQ_W-1:0];
    return error[EQ_W-1:0];
  endfunction

  // Precompensation table index for the bit at k, from bits k-2 .. k+1
  function automatic logic [3:0] precomp_index(input logic before2, input logic before1,
                                               input logic current, input logic after1);
    return {before2, before1, current, after1};
  endfunction

endpackage
