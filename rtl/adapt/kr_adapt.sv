// Adaptation and statistics: sample capture and replay for REDECODE, and the
// error histogram. We keep the tap load port idle, so the front end runs on the
// taps of its zone profile.
module kr_adapt
  import kr_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Kept for the tap adaptation, which the unit does not have yet
    parameter int unsigned FIR_TAPS = 12
    // verilator lint_on UNUSEDPARAM
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // registers from 0x800
    input  logic                                        seq_adapt_reg_valid,
    output logic                                        adapt_seq_reg_ready,
    input  reg_req_t                                    seq_adapt_reg_req,
    output logic                                        adapt_seq_rsp_valid,
    output reg_rsp_t                                    adapt_seq_rsp,
    // capture and replay
    input  logic     [       LANES-1:0][     ADC_W-1:0] adc_sample,
    input  logic                                        read_gate,
    input  logic                                        seq_rx_start,
    // verilator lint_off UNUSEDSIGNAL
    // Only the capture and replay flags are ours
    input  rx_cmd_t                                     seq_rx_cmd,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                        rx_seq_replay_busy,
    output logic                                        adapt_fe_replay_valid,
    output logic     [       LANES-1:0][     ADC_W-1:0] adapt_fe_replay_sample,
    // equalizer and target adaptation
    // verilator lint_off UNUSEDSIGNAL
    // Inputs of the tap and target adaptation, which the unit does not have yet
    input  logic                                        fe_eq_valid,
    input  logic     [       LANES-1:0][      EQ_W-1:0] fe_eq_sample,
    input  logic                                        tr_adapt_valid,
    input  logic     [       LANES-1:0]                 tr_adapt_decision,
    // verilator lint_on UNUSEDSIGNAL
    input  logic     [       LANES-1:0][      EQ_W-1:0] tr_adapt_error,
    output logic                                        adapt_fe_tap_valid,
    output logic     [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] adapt_fe_tap
);

  localparam int unsigned BINS = 16;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned LENGTH_W = $clog2(FULL_RATE_CYCLES + 1);

  logic                             capture_arm;
  logic                             capture_clear;
  logic                             hist_clear;
  logic                             capture_held;
  logic                             capturing;
  logic                             armed;
  logic                             replay_empty;
  logic [LENGTH_W-1:0]              capture_length;
  logic [    BINS-1:0][COUNT_W-1:0] hist_count;

  kr_adapt_regs u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_adapt_reg_valid(seq_adapt_reg_valid),
      .adapt_seq_reg_ready(adapt_seq_reg_ready),
      .seq_adapt_reg_req  (seq_adapt_reg_req),
      .adapt_seq_rsp_valid(adapt_seq_rsp_valid),
      .adapt_seq_rsp      (adapt_seq_rsp),
      .capture_arm        (capture_arm),
      .capture_clear      (capture_clear),
      .hist_clear         (hist_clear),
      .capture_held       (capture_held),
      .capturing          (capturing),
      .armed              (armed),
      .replaying          (rx_seq_replay_busy),
      .replay_empty       (replay_empty),
      .capture_length     (capture_length),
      .hist_count         (hist_count)
  );

  kr_adapt_capture u_capture (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .adc_sample            (adc_sample),
      .read_gate             (read_gate),
      .seq_rx_start          (seq_rx_start),
      .seq_rx_capture        (seq_rx_cmd.capture),
      .seq_rx_replay         (seq_rx_cmd.replay),
      .rx_seq_replay_busy    (rx_seq_replay_busy),
      .adapt_fe_replay_valid (adapt_fe_replay_valid),
      .adapt_fe_replay_sample(adapt_fe_replay_sample),
      .capture_arm           (capture_arm),
      .capture_clear         (capture_clear),
      .capture_held          (capture_held),
      .capturing             (capturing),
      .armed                 (armed),
      .replay_empty          (replay_empty),
      .capture_length        (capture_length)
  );

  kr_adapt_hist u_hist (
      .clk           (clk),
      .rst_n         (rst_n),
      .tr_adapt_valid(tr_adapt_valid),
      .tr_adapt_error(tr_adapt_error),
      .hist_clear    (hist_clear),
      .hist_count    (hist_count)
  );

  // Tap load port idle
  assign adapt_fe_tap_valid = 1'b0;
  assign adapt_fe_tap = '0;

endmodule
