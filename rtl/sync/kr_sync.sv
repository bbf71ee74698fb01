// Sync-mark detector and framer.
// The unit counts the inline bank's beats into read records, searches the hard
// decisions for SM1 and then SM2 in windows around their expected places, and
// sends the data LLRs of a framed sector in media order through a delay line that
// still holds data block 0 when SM2 decides the framing.
module kr_sync
  import kr_pkg::*;
#(
    parameter int unsigned LLR_W           = 6,
    parameter int unsigned PREAMBLE_OFFSET = READ_LEAD_MAX_BITS / 2,
    parameter int unsigned SYNC_WINDOW     = READ_LEAD_MAX_BITS / 2 + SM1_SEARCH_BITS
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           seq_rx_start,
    input  logic                           idet_sync_valid,
    output logic                           idet_sync_ready,
    input  logic  [2*LANES-1:0][LLR_W-1:0] idet_sync_llr,
    input  logic  [2*LANES-1:0]            idet_sync_hard,
    output logic                           sync_ilv_valid,
    input  logic                           sync_ilv_ready,
    output logic  [  LANES-1:0][LLR_W-1:0] sync_ilv_llr,
    output logic  [       15:0]            sync_ilv_index,
    output logic                           sync_sched_done,
    output mark_e                          sync_sched_mark,
    output logic  [       15:0]            sync_sched_data_start
);

  localparam int unsigned BEAT_LANES = 2 * LANES;
  localparam int unsigned RECORD_BEATS = RECORD_WORDS * LANES / BEAT_LANES;
  localparam int unsigned BEAT_INDEX_W = $clog2(RECORD_BEATS);
  localparam int unsigned SEARCH_LATENCY = 5;
  localparam int unsigned START_FIRST = PREAMBLE_OFFSET + BLOCK0_START - SYNC_WINDOW;
  localparam int unsigned START_LAST = PREAMBLE_OFFSET + BLOCK0_START + SYNC_WINDOW;
  localparam int unsigned FIRST_WORD = START_FIRST / BEAT_LANES;
  localparam int unsigned LAST_WORD = (START_LAST + MEDIA_BITS + MARK_BITS - 1) / BEAT_LANES;
  localparam int unsigned START_COUNT_W = 2;

  // The record holds the whole sector at the latest start in the window
  if (PREAMBLE_OFFSET + SYNC_WINDOW + SECTOR_BITS > RECORD_WORDS * LANES) begin : g_offset_check
    $error("PREAMBLE_OFFSET + SYNC_WINDOW must leave the sector inside the record");
  end
  if (SYNC_WINDOW < 1 || SYNC_WINDOW > PREAMBLE_OFFSET + PREAMBLE_BITS) begin : g_window_check
    $error("SYNC_WINDOW out of range");
  end

  // Sector beats and starts
  logic [BEAT_INDEX_W-1:0] beat_q;
  logic [START_COUNT_W-1:0] starts_q;
  logic beat_first;
  logic beat_store;
  logic store_ready;
  logic beat_accept;

  assign beat_first = beat_q == '0;
  assign beat_store = beat_q >= BEAT_INDEX_W'(FIRST_WORD) && beat_q <= BEAT_INDEX_W'(LAST_WORD);
  assign idet_sync_ready = (!beat_first || starts_q != '0) && (!beat_store || store_ready);
  assign beat_accept = idet_sync_valid && idet_sync_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (beat_accept) begin
      beat_q <= (beat_q == BEAT_INDEX_W'(RECORD_BEATS - 1)) ? '0 : beat_q + 1'b1;
    end
  end

  // A start that would overflow the count is dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts_q <= '0;
    end else if (seq_rx_start || (beat_accept && beat_first)) begin
      if (beat_accept && beat_first && !seq_rx_start) begin
        starts_q <= starts_q - 1'b1;
      end else if (seq_rx_start && !(beat_accept && beat_first) && starts_q != '1) begin
        starts_q <= starts_q + 1'b1;
      end
    end
  end

  // Mark search
  logic decide_valid;
  mark_e decide_mark;
  logic [15:0] decide_start;

  kr_sync_search #(
      .PREAMBLE_OFFSET(PREAMBLE_OFFSET),
      .SYNC_WINDOW    (SYNC_WINDOW)
  ) u_search (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_valid  (beat_accept),
      .beat_index  (beat_q),
      .beat_hard   (idet_sync_hard),
      .decide_valid(decide_valid),
      .decide_mark (decide_mark),
      .decide_start(decide_start)
  );

  assign sync_sched_done = decide_valid;
  assign sync_sched_mark = decide_valid ? decide_mark : MARK_NONE;
  assign sync_sched_data_start = decide_start;

  // Delay line and output
  kr_sync_frame #(
      .LLR_W          (LLR_W),
      .PREAMBLE_OFFSET(PREAMBLE_OFFSET),
      .SYNC_WINDOW    (SYNC_WINDOW),
      .SEARCH_LATENCY (SEARCH_LATENCY)
  ) u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_write    (beat_accept && beat_store),
      .beat_llr      (idet_sync_llr),
      .store_ready   (store_ready),
      .decide_valid  (decide_valid),
      .decide_mark   (decide_mark),
      .decide_start  (decide_start),
      .sync_ilv_valid(sync_ilv_valid),
      .sync_ilv_ready(sync_ilv_ready),
      .sync_ilv_llr  (sync_ilv_llr),
      .sync_ilv_index(sync_ilv_index)
  );

endmodule
