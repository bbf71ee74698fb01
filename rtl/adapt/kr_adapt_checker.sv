// Assertions for the adaptation and statistics unit
module kr_adapt_checker #(
    localparam int unsigned LANES       = kr_pkg::LANES,
    localparam int unsigned EQ_W        = kr_pkg::EQ_W,
    localparam int unsigned TARGET_TAPS = kr_pkg::TARGET_TAPS,
    localparam int unsigned TARGET_W    = kr_pkg::TARGET_W,
    localparam int unsigned LLR_BINS    = 1 << (kr_pkg::LLR_W_MAX - 1),
    localparam int unsigned BINS        = 16,
    localparam int unsigned COUNT_W     = 32,
    localparam int unsigned LENGTH_W    = $clog2(kr_pkg::FULL_RATE_CYCLES + 1),
    localparam int unsigned RAM_ADDR_W  = $clog2(kr_pkg::FULL_RATE_CYCLES)
) (
    input logic clk,
    input logic rst_n,

    input logic seq_adapt_reg_valid,
    input logic adapt_seq_reg_ready,
    input logic adapt_seq_rsp_valid,
    input logic read_gate,
    input logic seq_rx_start,
    input logic seq_rx_replay,
    input logic rx_seq_replay_busy,
    input logic adapt_fe_replay_valid,
    input logic adapt_fe_tap_valid,

    input logic                               capture_start,
    input logic                               ram_write,
    input logic                               ram_enable,
    input logic [RAM_ADDR_W-1:0]              ram_addr,
    input logic [  LENGTH_W-1:0]              capture_length,
    input logic                               hist_clear,
    input logic [      BINS-1:0][COUNT_W-1:0] hist_count,

    input logic                             llr_hist_clear,
    input logic                             llr_snapshot,
    input logic                             llr_accumulate,
    input logic [LLR_BINS-1:0][COUNT_W-1:0] llr_hist_count,

    input logic                                 tap_enable,
    input logic                                 sector_open,
    input logic                                 adapt_rx_target_apply,
    input logic [TARGET_TAPS-1:0][TARGET_W-1:0] adapt_rx_target,
    input logic [TARGET_TAPS-1:0][TARGET_W-1:0] profile_target,
    input logic [TARGET_TAPS-1:0][TARGET_W-1:0] error_target,
    input logic                                 stream_used,
    input logic                                 factor_valid,
    input logic                                 sign_error,
    input logic [      LANES-1:0][    EQ_W-1:0] factor,
    input logic [      LANES-1:0][    EQ_W-1:0] tr_adapt_error
);

  // Assertions sample the reset that the design uses asynchronously
  // verilator lint_off SYNCASYNCNET

  logic request_take;

  assign request_take = seq_adapt_reg_valid && adapt_seq_reg_ready;

  // Ports
  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {adapt_seq_reg_ready, adapt_seq_rsp_valid, rx_seq_replay_busy, adapt_fe_replay_valid}
  ))
  else $error("adaptation control output unknown");

  a_tap_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_fe_tap_valid |-> $past(tap_enable))
  else $error("tap load with the tap adaptation off");

  // Register handshake
  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) request_take |=> !adapt_seq_reg_ready)
  else $error("register request taken while one is in flight");

  a_response_follows :
  assert property (@(posedge clk) disable iff (!rst_n) request_take |=> ##1 adapt_seq_rsp_valid)
  else $error("register request without its response");

  a_response_once :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_seq_rsp_valid |-> $past(
      request_take, 2
  ) && !$past(
      adapt_seq_rsp_valid
  ))
  else $error("register response without a request");

  // Capture
  a_capture_start_timing :
  assert property (@(posedge clk) disable iff (!rst_n) capture_start |-> $past(
      read_gate, 2
  ) && !$past(
      read_gate, 3
  ))
  else $error("capture start is not two edges after the read gate rose");

  a_no_read_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_rx_start && !seq_rx_replay |-> !rx_seq_replay_busy)
  else $error("read start during a replay");

  a_no_write_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> !rx_seq_replay_busy)
  else $error("capture buffer written during a replay");

  a_ram_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ram_enable |-> ram_addr < RAM_ADDR_W'(kr_pkg::FULL_RATE_CYCLES))
  else $error("capture buffer address %0d past the buffer", ram_addr);

  a_length_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    capture_length <= LENGTH_W'(kr_pkg::FULL_RATE_CYCLES))
  else $error("capture length %0d past the buffer", capture_length);

  // Replay
  a_replay_in_busy :
  assert property (@(posedge clk) disable iff (!rst_n) adapt_fe_replay_valid |-> rx_seq_replay_busy)
  else $error("replay word outside a replay");

  a_replay_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      adapt_fe_replay_valid
  ) |-> $fell(
      rx_seq_replay_busy
  ))
  else $error("replay word gap inside a replay");

  a_busy_ends_with_word :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      rx_seq_replay_busy
  ) |-> $fell(
      adapt_fe_replay_valid
  ))
  else $error("replay ended without its last word");

  // Histogram
  for (genvar bin = 0; bin < BINS; bin++) begin : g_bin
    a_count_rises :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        hist_clear
    ) |-> hist_count[bin] >= $past(
        hist_count[bin]
    ))
    else $error("histogram bin %0d decreased without a clear", bin);
  end

  for (genvar bin = 0; bin < LLR_BINS; bin++) begin : g_llr_bin
    a_llr_count_rises :
    assert property (@(posedge clk) disable iff (!rst_n) !$past(
        llr_hist_clear
    ) && !$past(
        llr_snapshot
    ) && $stable(
        llr_accumulate
    ) |-> llr_hist_count[bin] >= $past(
        llr_hist_count[bin]
    ))
    else $error("LLR histogram bin %0d decreased without a clear or a sector end", bin);
  end

  // LMS
  a_target_holds :
  assert property (@(posedge clk) disable iff (!rst_n) sector_open || seq_rx_start |=> $stable(
      adapt_rx_target
  ) && $stable(
      adapt_rx_target_apply
  ))
  else $error("applied target changed inside a sector");

  // Slicer error. When our error target is the sector's target, which timing
  // recovery also uses, our error must be the one it sent with the word.
  logic [TARGET_TAPS-1:0][TARGET_W-1:0] sector_target_q;
  logic                                 target_match;

  always_ff @(posedge clk) begin
    if (seq_rx_start) begin
      sector_target_q <= adapt_rx_target_apply ? adapt_rx_target : profile_target;
    end
  end

  assign target_match = stream_used && error_target == sector_target_q;

  a_error_matches :
  assert property (@(posedge clk) disable iff (!rst_n) factor_valid && !sign_error && $past(
      target_match, 2
  ) |-> factor == $past(
      tr_adapt_error, 3
  ))
  else $error("slicer error differs from timing recovery's");

endmodule
