// Framing delay line, lane rotator and media index.
// Input beats that may hold data are written to a circular buffer of 16-LLR words.
// Once a sector's framing is decided, the reader releases the words before the
// data start, fetches the data words into a short word queue, and the rotator cuts
// them into beats of eight LLRs in media order, skipping SM2. The buffer counts its
// free words so that words released ahead of their write are credited in advance.
module kr_sync_frame
  import kr_pkg::*;
#(
    parameter  int unsigned LLR_W           = 6,
    parameter  int unsigned PREAMBLE_OFFSET = READ_LEAD_MAX_BITS / 2,
    parameter  int unsigned SYNC_WINDOW     = READ_LEAD_MAX_BITS / 2 + SM1_SEARCH_BITS,
    parameter  int unsigned SEARCH_LATENCY  = 5,
    localparam int unsigned BEAT_LANES      = 2 * LANES,
    localparam int unsigned STREAM_BIT_W    = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic                             beat_write,
    input  logic [BEAT_LANES-1:0][LLR_W-1:0] beat_llr,
    output logic                             store_ready,

    input logic                     decide_valid,
    input mark_e                    decide_mark,
    input logic  [STREAM_BIT_W-1:0] decide_start,

    output logic                        sync_ilv_valid,
    input  logic                        sync_ilv_ready,
    output logic [LANES-1:0][LLR_W-1:0] sync_ilv_llr,
    output logic [     15:0]            sync_ilv_index
);

  localparam int unsigned LANE_W = $clog2(BEAT_LANES);
  localparam int unsigned WORD_W = BEAT_LANES * LLR_W;

  // Stored words, counted in input beats of the sector
  localparam int unsigned MARK_SPACING = MARK2_START - MARK1_START;
  localparam int unsigned DATA_SPAN = MEDIA_BITS + MARK_BITS;
  localparam int unsigned START_FIRST = PREAMBLE_OFFSET + BLOCK0_START - SYNC_WINDOW;
  localparam int unsigned START_LAST = PREAMBLE_OFFSET + BLOCK0_START + SYNC_WINDOW;
  localparam int unsigned FIRST_WORD = START_FIRST / BEAT_LANES;
  localparam int unsigned LAST_WORD = (START_LAST + DATA_SPAN - 1) / BEAT_LANES;
  localparam int unsigned STORE_WORDS = LAST_WORD - FIRST_WORD + 1;
  localparam int unsigned DECIDE_WORD = (START_LAST - 1 + MARK_SPACING) / BEAT_LANES;
  localparam int unsigned DELAY_WORDS = DECIDE_WORD - FIRST_WORD + 1 + SEARCH_LATENCY + 1;
  localparam int unsigned ADDR_W = $clog2(DELAY_WORDS);
  localparam int unsigned WORD_COUNT_W = $clog2(STORE_WORDS + 1);
  localparam int unsigned FILL_W = WORD_COUNT_W + 1;
  localparam int unsigned LOST_STEP = STORE_WORDS % DELAY_WORDS;

  // Output beats
  localparam int unsigned DATA_BEATS = MEDIA_BITS / LANES;
  localparam int unsigned BLOCK0_BEATS = BLOCK0_BITS / LANES;
  localparam int unsigned BEAT_COUNT_W = $clog2(DATA_BEATS);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);

  typedef enum logic {
    READ_IDLE,
    READ_RUN
  } read_state_e;

  typedef struct packed {
    logic                    lost;
    logic [WORD_COUNT_W-1:0] skip;
    logic [WORD_COUNT_W-1:0] fetch;
    logic [WORD_COUNT_W-1:0] trail;
    logic [LANE_W-1:0]       offset;
  } plan_t;

  // Buffer fill, negative while released words are still to come
  logic signed [FILL_W-1:0] fill_q;
  logic [ADDR_W-1:0] write_addr_q;
  logic [ADDR_W-1:0] read_addr_q;
  logic fetch;
  logic [WORD_COUNT_W-1:0] release_words;
  logic [ADDR_W-1:0] release_step;
  logic [ADDR_W:0] release_addr;

  assign store_ready = fill_q < $signed(FILL_W'(DELAY_WORDS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (beat_write || fetch || release_words != '0) begin
      fill_q <= fill_q + FILL_W'(beat_write) - FILL_W'(fetch) - FILL_W'({1'b0, release_words});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
    end else if (beat_write) begin
      write_addr_q <= (write_addr_q == ADDR_W'(DELAY_WORDS - 1)) ? '0 : write_addr_q + 1'b1;
    end
  end

  // Fetches and releases never fall in the same cycle
  assign release_addr = {1'b0, read_addr_q} + {1'b0, fetch ? ADDR_W'(1) : release_step};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_addr_q <= '0;
    end else if (fetch || release_words != '0) begin
      read_addr_q <= (release_addr >= (ADDR_W + 1)'(DELAY_WORDS)) ?
          ADDR_W'(release_addr - (ADDR_W + 1)'(DELAY_WORDS)) : ADDR_W'(release_addr);
    end
  end

  logic [WORD_W-1:0] read_data;

  kr_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(DELAY_WORDS)
  ) u_delay (
      .clk       (clk),
      .write_en  (beat_write),
      .write_addr(write_addr_q),
      .write_data(beat_llr),
      .read_en   (fetch),
      .read_addr (read_addr_q),
      .read_data (read_data)
  );

  // Decision waiting for the reader
  logic  plan_valid_q;
  plan_t plan_q;
  plan_t plan_new;
  logic  plan_take;

  always_comb begin
    logic [STREAM_BIT_W-LANE_W-1:0] first_word;
    logic [STREAM_BIT_W-LANE_W-1:0] last_word;
    first_word = decide_start[STREAM_BIT_W-1:LANE_W];
    last_word = (STREAM_BIT_W - LANE_W)'((decide_start + STREAM_BIT_W'(DATA_SPAN - 1)) >> LANE_W);
    plan_new.lost = decide_mark == MARK_NONE;
    plan_new.skip = WORD_COUNT_W'(first_word - (STREAM_BIT_W - LANE_W)'(FIRST_WORD));
    plan_new.fetch = WORD_COUNT_W'(last_word - first_word + 1'b1);
    plan_new.trail = WORD_COUNT_W'((STREAM_BIT_W - LANE_W)'(LAST_WORD) - last_word);
    plan_new.offset = decide_start[LANE_W-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid_q <= 1'b0;
    end else if (decide_valid || plan_take) begin
      plan_valid_q <= decide_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (decide_valid) begin
      plan_q <= plan_new;
    end
  end

  // Reader
  read_state_e state_q;
  logic [WORD_COUNT_W-1:0] fetch_left_q;
  logic [WORD_COUNT_W-1:0] trail_q;
  logic [LANE_W-1:0] offset_q;
  logic [BEAT_COUNT_W-1:0] beat_q;
  logic fetch_busy_q;
  logic emit;
  logic emit_last;

  assign plan_take = state_q == READ_IDLE && plan_valid_q;
  assign emit_last = emit && beat_q == BEAT_COUNT_W'(DATA_BEATS - 1);

  always_comb begin
    release_words = '0;
    release_step  = '0;
    if (plan_take) begin
      release_words = plan_q.lost ? WORD_COUNT_W'(STORE_WORDS) : plan_q.skip;
      release_step  = plan_q.lost ? ADDR_W'(LOST_STEP) : ADDR_W'(plan_q.skip);
    end else if (emit_last) begin
      release_words = trail_q;
      release_step  = ADDR_W'(trail_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= READ_IDLE;
    end else if (plan_take || emit_last) begin
      state_q <= (plan_take && !plan_q.lost) ? READ_RUN : READ_IDLE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_left_q <= '0;
    end else if (plan_take || fetch) begin
      fetch_left_q <= plan_take ? (plan_q.lost ? '0 : plan_q.fetch) : fetch_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_take) begin
      trail_q <= plan_q.trail;
    end
  end

  // Word queue
  logic [QUEUE_DEPTH-1:0][WORD_W-1:0] queue_q;
  logic [QUEUE_W-1:0] queue_head_q;
  logic [QUEUE_W:0] queue_count_q;
  logic [1:0] queue_pop;
  logic [QUEUE_W-1:0] queue_tail;

  assign fetch = state_q == READ_RUN && fetch_left_q != '0 && fill_q > $signed(
      FILL_W'(0)
  ) && queue_count_q + (QUEUE_W + 1)'(fetch_busy_q) < (QUEUE_W + 1)'(QUEUE_DEPTH);
  assign queue_tail = queue_head_q + QUEUE_W'(queue_count_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_busy_q <= 1'b0;
    end else begin
      fetch_busy_q <= fetch;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_busy_q) begin
      queue_q[queue_tail] <= read_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q  <= '0;
      queue_count_q <= '0;
    end else if (emit_last) begin
      queue_head_q  <= '0;
      queue_count_q <= '0;
    end else if (fetch_busy_q || emit) begin
      queue_head_q  <= queue_head_q + QUEUE_W'(queue_pop);
      queue_count_q <= queue_count_q + (QUEUE_W + 1)'(fetch_busy_q) - (QUEUE_W + 1)'(queue_pop);
    end
  end

  // Rotator
  logic [LANE_W+1:0] offset_sum;
  logic enough_words;
  logic [2*BEAT_LANES-1:0][LLR_W-1:0] word_pair;
  logic [LANES-1:0][LLR_W-1:0] beat_llr_out;

  // A beat may not pop more words than the queue holds, which matters when it steps over SM2
  assign enough_words = queue_count_q >=
      ((offset_q > LANE_W'(BEAT_LANES - LANES) || offset_sum[LANE_W+1]) ?
      (QUEUE_W + 1)'(2) : (QUEUE_W + 1)'(1));
  assign emit = state_q == READ_RUN && enough_words && (!sync_ilv_valid || sync_ilv_ready);

  // The beat after the last of block 0 steps over SM2 as well
  assign offset_sum = (LANE_W + 2)'(offset_q) + ((beat_q == BEAT_COUNT_W'(BLOCK0_BEATS - 1)) ?
      (LANE_W + 2)'(LANES + MARK_BITS) : (LANE_W + 2)'(LANES));
  assign queue_pop = emit ? offset_sum[LANE_W+1:LANE_W] : 2'd0;

  assign word_pair = {queue_q[queue_head_q+QUEUE_W'(1)], queue_q[queue_head_q]};

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      beat_llr_out[lane] = word_pair[(LANE_W+1)'(offset_q)+(LANE_W+1)'(lane)];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= '0;
      beat_q   <= '0;
    end else if (plan_take || emit) begin
      offset_q <= plan_take ? plan_q.offset : offset_sum[LANE_W-1:0];
      beat_q   <= plan_take ? '0 : beat_q + 1'b1;
    end
  end

  // Output register
  logic out_valid_q;
  logic [LANES-1:0][LLR_W-1:0] out_llr_q;
  logic [BEAT_COUNT_W-1:0] out_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (emit || sync_ilv_ready) begin
      out_valid_q <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      out_llr_q  <= beat_llr_out;
      out_beat_q <= beat_q;
    end
  end

  assign sync_ilv_valid = out_valid_q;
  assign sync_ilv_llr   = out_llr_q;
  assign sync_ilv_index = 16'({out_beat_q, 3'b000});

endmodule
