// Assertions for kr_det
module kr_det_checker
  import kr_pkg::*;
#(
    parameter int unsigned LLR_W       = 6,
    parameter int unsigned IO_LANES    = 2 * LANES,
    parameter int unsigned SEGMENT_W   = 8,
    parameter int unsigned WORD_W      = 5,
    parameter int unsigned QUEUE_W     = 4,
    parameter int unsigned QUEUE_WORDS = 16,
    parameter int unsigned BLOCK_WORDS = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            start,
    input logic                            in_valid,
    input logic                            in_ready,
    input logic [ IO_LANES-1:0][ EQ_W-1:0] in_sample,
    input logic [ IO_LANES-1:0]            in_erasure,
    input logic [ IO_LANES-1:0][LLR_W-1:0] in_apriori,
    input logic                            out_valid,
    input logic                            out_ready,
    input logic [ IO_LANES-1:0][LLR_W-1:0] out_llr,
    input logic [ IO_LANES-1:0]            out_hard,
    input logic [SEGMENT_W-1:0]            in_segment_q,
    input logic [   WORD_W-1:0]            in_word_q,
    input logic [    QUEUE_W:0]            queue_count_q,
    input logic [    QUEUE_W:0]            queue_pop_words,
    input logic                            out_last_beat,
    input logic                            queue_push,
    input logic                            queue_pop
);

  localparam logic [LLR_W-1:0] LLR_FORBIDDEN = {1'b1, {(LLR_W - 1) {1'b0}}};

  // Assertions sample the reset that the design uses asynchronously
  // verilator lint_off SYNCASYNCNET

  // Stream handshakes
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_ready |=> in_valid && $stable(
      {start, in_sample, in_erasure, in_apriori}
  ))
  else $error("input beat changed while it waited");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      {out_llr, out_hard}
  ))
  else $error("output beat changed while it waited");

  a_start_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_ready |-> start == ((in_segment_q == '0) && (in_word_q == '0)))
  else $error("start does not mark the first beat of a sector");

  // Both ports closed in reset
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready && !out_valid)
  else $error("stream port open in reset");

  // One output beat per input beat, never ahead of its input
  logic [31:0] in_count_q;
  logic [31:0] out_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count_q  <= '0;
      out_count_q <= '0;
    end else begin
      if (in_valid && in_ready) begin
        in_count_q <= in_count_q + 1'b1;
      end
      if (out_valid && out_ready) begin
        out_count_q <= out_count_q + 1'b1;
      end
    end
  end

  a_out_after_in :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_ready |-> out_count_q < in_count_q)
  else $error("output beat without its input beat");

  // Symmetric LLR range
  for (genvar i = 0; i < IO_LANES; i++) begin : g_lane
    a_llr_symmetric :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_llr[i] != LLR_FORBIDDEN)
    else $error("LLR lane %0d outside the symmetric range", i);
  end

  // Output queue
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_push |-> queue_count_q <= (QUEUE_W + 1)'(QUEUE_WORDS - BLOCK_WORDS))
  else $error("output queue overflow");

  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_pop |-> queue_count_q >= queue_pop_words)
  else $error("output beat taken from words not yet read");

  // Padding lanes of a record's last beat
  localparam int unsigned PAD_FIRST = LANES * ((RECORD_WORDS - 1) % (IO_LANES / LANES) + 1);

  if (PAD_FIRST < IO_LANES) begin : g_padding
    a_padding_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_last_beat |-> (out_llr[IO_LANES-1:PAD_FIRST] == '0) &&
          (out_hard[IO_LANES-1:PAD_FIRST] == '0))
    else $error("padding lanes of the last beat are not zero");
  end

  // verilator lint_on SYNCASYNCNET

endmodule
