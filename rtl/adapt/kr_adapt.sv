// Adaptation and statistics: LMS of the FIR taps and the target, sample
// capture and replay for REDECODE, and the histograms of the slicer error and
// of the inline bank's LLR magnitudes. The adapted taps go to the front end
// whenever they move, the adapted target to the read path only between
// sectors.
module kr_adapt
  import kr_pkg::*;
#(
    parameter int unsigned FIR_TAPS = 12,
    parameter int unsigned LLR_W = 6,
    parameter int unsigned DECISION_LATENCY = 5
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
    // Only the capture and replay flags, the taps and the target are ours
    input  rx_cmd_t                                     seq_rx_cmd,
    input  profile_t                                    seq_rx_profile,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                        rx_seq_replay_busy,
    output logic                                        adapt_fe_replay_valid,
    output logic     [       LANES-1:0][     ADC_W-1:0] adapt_fe_replay_sample,
    // equalizer and target adaptation
    input  logic     [       LANES-1:0][     ADC_W+1:0] fe_adapt_sample,
    input  logic                                        fe_eq_valid,
    input  logic                                        fe_eq_first,
    input  logic     [       LANES-1:0][      EQ_W-1:0] fe_eq_sample,
    input  logic                                        fe_ta_flag,
    input  logic                                        tr_adapt_valid,
    input  logic     [       LANES-1:0]                 tr_adapt_decision,
    input  logic     [       LANES-1:0][      EQ_W-1:0] tr_adapt_error,
    output logic                                        adapt_fe_tap_valid,
    output logic     [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] adapt_fe_tap,
    output logic                                        adapt_rx_target_apply,
    output logic     [ TARGET_TAPS-1:0][  TARGET_W-1:0] adapt_rx_target,
    // inline bank LLRs
    input  logic                                        idet_sync_valid,
    input  logic                                        idet_sync_ready,
    input  logic     [     2*LANES-1:0][     LLR_W-1:0] idet_sync_llr
);

  localparam int unsigned BINS = 16;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned LENGTH_W = $clog2(FULL_RATE_CYCLES + 1);
  localparam int unsigned LLR_BINS = 1 << (LLR_W_MAX - 1);
  localparam int unsigned MU_W = 4;
  localparam int unsigned DECIMATION_W = 3;
  localparam int unsigned WINDOWS_W = 16;

  logic                                    capture_arm;
  logic                                    capture_clear;
  logic                                    hist_clear;
  logic                                    capture_held;
  logic                                    capturing;
  logic                                    armed;
  logic                                    replay_empty;
  logic [    LENGTH_W-1:0]                 capture_length;
  logic [        BINS-1:0][   COUNT_W-1:0] hist_count;
  logic                                    llr_hist_clear;
  logic                                    llr_accumulate;
  logic [    LLR_BINS-1:0][   COUNT_W-1:0] llr_hist_count;

  logic                                    tap_enable;
  logic                                    tap_freeze;
  logic                                    target_enable;
  logic                                    target_freeze;
  logic                                    sign_error;
  logic                                    carry;
  logic [DECIMATION_W-1:0]                 decimation;
  logic [        MU_W-1:0]                 tap_mu;
  logic [        MU_W-1:0]                 target_mu;
  logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] tap;
  logic [ TARGET_TAPS-1:0][  TARGET_W-1:0] target;
  logic [   WINDOWS_W-1:0]                 windows;
  logic                                    sector_open;
  logic [FIR_TAPS_MAX-1:0]                 tap_write;
  logic [  FIR_COEF_W-1:0]                 tap_write_value;
  logic [ TARGET_TAPS-1:0]                 target_write;
  logic [ TARGET_TAPS-1:0][  TARGET_W-1:0] target_write_value;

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
      .llr_hist_clear     (llr_hist_clear),
      .capture_held       (capture_held),
      .capturing          (capturing),
      .armed              (armed),
      .replaying          (rx_seq_replay_busy),
      .replay_empty       (replay_empty),
      .capture_length     (capture_length),
      .hist_count         (hist_count),
      .llr_hist_count     (llr_hist_count),
      .tap_enable         (tap_enable),
      .tap_freeze         (tap_freeze),
      .target_enable      (target_enable),
      .target_freeze      (target_freeze),
      .sign_error         (sign_error),
      .carry              (carry),
      .decimation         (decimation),
      .tap_mu             (tap_mu),
      .target_mu          (target_mu),
      .llr_accumulate     (llr_accumulate),
      .tap                (tap),
      .target             (target),
      .windows            (windows),
      .sector_open        (sector_open),
      .target_applied     (adapt_rx_target_apply),
      .tap_write          (tap_write),
      .tap_write_value    (tap_write_value),
      .target_write       (target_write),
      .target_write_value (target_write_value)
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

  kr_adapt_llr_hist #(
      .LLR_W(LLR_W)
  ) u_llr_hist (
      .clk            (clk),
      .rst_n          (rst_n),
      .idet_sync_valid(idet_sync_valid),
      .idet_sync_ready(idet_sync_ready),
      .idet_sync_llr  (idet_sync_llr),
      .accumulate     (llr_accumulate),
      .hist_clear     (llr_hist_clear),
      .hist_count     (llr_hist_count)
  );

  kr_adapt_lms #(
      .FIR_TAPS        (FIR_TAPS),
      .DECISION_LATENCY(DECISION_LATENCY)
  ) u_lms (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_rx_start         (seq_rx_start),
      .profile_tap          (seq_rx_profile.fir_tap),
      .profile_target       (seq_rx_profile.target),
      .read_gate            (read_gate),
      .replay_busy          (rx_seq_replay_busy),
      .tap_enable           (tap_enable),
      .tap_freeze           (tap_freeze),
      .target_enable        (target_enable),
      .target_freeze        (target_freeze),
      .sign_error           (sign_error),
      .carry                (carry),
      .decimation           (decimation),
      .tap_mu               (tap_mu),
      .target_mu            (target_mu),
      .fe_adapt_sample      (fe_adapt_sample),
      .fe_eq_valid          (fe_eq_valid),
      .fe_eq_first          (fe_eq_first),
      .fe_eq_sample         (fe_eq_sample),
      .fe_ta_flag           (fe_ta_flag),
      .tr_adapt_valid       (tr_adapt_valid),
      .tr_adapt_decision    (tr_adapt_decision),
      .tap_write            (tap_write),
      .tap_write_value      (tap_write_value),
      .target_write         (target_write),
      .target_write_value   (target_write_value),
      .tap                  (tap),
      .target               (target),
      .windows              (windows),
      .sector_open          (sector_open),
      .adapt_fe_tap_valid   (adapt_fe_tap_valid),
      .adapt_fe_tap         (adapt_fe_tap),
      .adapt_rx_target_apply(adapt_rx_target_apply),
      .adapt_rx_target      (adapt_rx_target)
  );

endmodule
