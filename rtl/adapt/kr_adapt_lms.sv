// LMS of the FIR taps and the target. The gradient half delivers one word of
// gradient terms per cycle, and here we sum them over each window, scale the
// sums by the step shifts and move the working taps and target. The taps go to the
// front end after every change, while the target reaches the read path only
// between sectors.
module kr_adapt_lms
  import kr_pkg::*;
#(
    parameter int unsigned FIR_TAPS = 12,
    parameter int unsigned DECISION_LATENCY = 5,
    localparam int unsigned A_W = ADC_W + 2,
    localparam int unsigned MU_W = 4,
    localparam int unsigned DECIMATION_W = 3,
    localparam int unsigned WINDOWS_W = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                                    seq_rx_start,
    input logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] profile_tap,
    input logic [ TARGET_TAPS-1:0][  TARGET_W-1:0] profile_target,
    input logic                                    read_gate,
    input logic                                    replay_busy,

    input logic                    tap_enable,
    input logic                    tap_freeze,
    input logic                    target_enable,
    input logic                    target_freeze,
    input logic                    sign_error,
    input logic                    carry,
    input logic [DECIMATION_W-1:0] decimation,
    input logic [        MU_W-1:0] tap_mu,
    input logic [        MU_W-1:0] target_mu,

    input logic [LANES-1:0][ A_W-1:0] fe_adapt_sample,
    input logic                       fe_eq_valid,
    input logic                       fe_eq_first,
    input logic [LANES-1:0][EQ_W-1:0] fe_eq_sample,
    input logic                       fe_ta_flag,
    input logic                       tr_adapt_valid,
    input logic [LANES-1:0]           tr_adapt_decision,

    input logic [FIR_TAPS_MAX-1:0]               tap_write,
    input logic [  FIR_COEF_W-1:0]               tap_write_value,
    input logic [ TARGET_TAPS-1:0]               target_write,
    input logic [ TARGET_TAPS-1:0][TARGET_W-1:0] target_write_value,

    output logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] tap,
    output logic [ TARGET_TAPS-1:0][  TARGET_W-1:0] target,
    output logic [   WINDOWS_W-1:0]                 windows,
    output logic                                    sector_open,

    output logic                                    adapt_fe_tap_valid,
    output logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] adapt_fe_tap,
    output logic                                    adapt_rx_target_apply,
    output logic [ TARGET_TAPS-1:0][  TARGET_W-1:0] adapt_rx_target
);

  localparam int unsigned GRAD_W = 20;
  localparam int unsigned TARGET_GRAD_W = 12;
  localparam int unsigned SUM_W = 30;
  localparam int unsigned TARGET_SUM_W = 22;
  localparam int unsigned TAP_FRACTION = 14;
  localparam int unsigned TARGET_FRACTION = 10;
  localparam int unsigned TAP_W = FIR_COEF_W + TAP_FRACTION;
  localparam int unsigned WORK_TARGET_W = TARGET_W + TARGET_FRACTION;
  localparam int unsigned SUM_LOW_W = SUM_W / 2;
  localparam int unsigned SUM_HIGH_W = SUM_W - SUM_LOW_W;
  localparam int unsigned TAP_STEP_W = TAP_W + 1;
  localparam int unsigned TARGET_STEP_W = WORK_TARGET_W + 1;
  localparam int unsigned TAP_MOVE_W = TAP_W + 2;
  localparam int unsigned TARGET_MOVE_W = WORK_TARGET_W + 2;
  localparam int unsigned TAP_SPLIT = TAP_MOVE_W / 2;
  localparam int unsigned TAP_UPPER = TAP_MOVE_W - TAP_SPLIT;
  localparam logic [TARGET_TAPS-1:0][TARGET_W-1:0] TARGET_RESET = {
    8'hF0, 8'hE0, 8'h00, 8'h20, 8'h10
  };

  // Gradient half
  logic                                       grad_valid;
  logic                                       grad_first;
  logic                                       grad_last;
  logic [FIR_TAPS_MAX-1:0][       GRAD_W-1:0] grad_tap;
  logic [ TARGET_TAPS-1:1][TARGET_GRAD_W-1:0] grad_target;
  logic [ TARGET_TAPS-1:0][     TARGET_W-1:0] target_next;

  kr_adapt_lms_grad #(
      .FIR_TAPS        (FIR_TAPS),
      .DECISION_LATENCY(DECISION_LATENCY)
  ) u_grad (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (seq_rx_start),
      .sign_error       (sign_error),
      .decimation       (decimation),
      .target_now       (target),
      .target_start     (target_next),
      .fe_adapt_sample  (fe_adapt_sample),
      .fe_eq_valid      (fe_eq_valid),
      .fe_eq_first      (fe_eq_first),
      .fe_eq_sample     (fe_eq_sample),
      .fe_ta_flag       (fe_ta_flag),
      .tr_adapt_valid   (tr_adapt_valid),
      .tr_adapt_decision(tr_adapt_decision),
      .grad_valid       (grad_valid),
      .grad_first       (grad_first),
      .grad_last        (grad_last),
      .grad_tap         (grad_tap),
      .grad_target      (grad_target)
  );

  // Window sums. The tap sums are kept as two halves with the carry between
  // them registered, which halves the carry chain of the accumulator. The
  // pending carry is added back when the step is formed.
  logic [FIR_TAPS_MAX-1:0][     SUM_LOW_W:0] low_sum;
  logic                                      sum_last_q;
  logic [FIR_TAPS_MAX-1:0][   SUM_LOW_W-1:0] sum_low_q;
  logic [FIR_TAPS_MAX-1:0][  SUM_HIGH_W-1:0] sum_high_q;
  logic [FIR_TAPS_MAX-1:0]                   sum_carry_q;
  logic [FIR_TAPS_MAX-1:0][       SUM_W-1:0] sum_tap;
  logic [ TARGET_TAPS-1:1][TARGET_SUM_W-1:0] sum_target_q;
  logic [FIR_TAPS_MAX-1:0][       SUM_W-1:0] grad_tap_wide;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_last_q <= 1'b0;
    end else begin
      sum_last_q <= grad_valid && grad_last && !seq_rx_start;
    end
  end

  always_comb begin
    for (int k = 0; k < FIR_TAPS_MAX; k++) begin
      grad_tap_wide[k] = SUM_W'(signed'(grad_tap[k]));
      low_sum[k] = (grad_first ? '0 : {1'b0, sum_low_q[k]}) +
          {1'b0, grad_tap_wide[k][SUM_LOW_W-1:0]};
      sum_tap[k] = {sum_high_q[k] + SUM_HIGH_W'(sum_carry_q[k]), sum_low_q[k]};
    end
  end

  always_ff @(posedge clk) begin
    if (grad_valid) begin
      for (int k = 0; k < FIR_TAPS_MAX; k++) begin
        sum_low_q[k] <= low_sum[k][SUM_LOW_W-1:0];
        sum_carry_q[k] <= low_sum[k][SUM_LOW_W];
        sum_high_q[k] <= (grad_first ? '0 : sum_high_q[k] + SUM_HIGH_W'(sum_carry_q[k])) +
            grad_tap_wide[k][SUM_W-1:SUM_LOW_W];
      end
      for (int j = 1; j < TARGET_TAPS; j++) begin
        sum_target_q[j] <= (grad_first ? '0 : sum_target_q[j]) +
            TARGET_SUM_W'(signed'(grad_target[j]));
      end
    end
  end

  // Rounded steps. The half for rounding is not added here: we keep the
  // shifted sum and the bit below it, and the update adds that bit as a carry
  // in. A step is clamped to one bit more than the value it moves, which
  // leaves every saturated result unchanged and shortens the update adder.
  function automatic logic [SUM_W-1:0] shift_down(input logic [SUM_W-1:0] value,
                                                  input logic [MU_W-1:0] shift);
    return SUM_W'(signed'(value) >>> shift);
  endfunction

  // The index keeps the width of the shift, so it wraps to 15 for a shift of 0,
  // which stays inside the sum and is masked
  function automatic logic round_bit(input logic [SUM_W-1:0] value, input logic [MU_W-1:0] shift);
    return (shift != '0) && value[{1'b0, MU_W'(shift-MU_W'(1))}];
  endfunction

  // Saturate to a signed value of the given width, the one clamp of the steps
  // and the updates
  function automatic logic [SUM_W-1:0] saturate(input logic [SUM_W-1:0] value,
                                                input int unsigned width);
    logic signed [SUM_W-1:0] high;
    logic signed [SUM_W-1:0] low;
    high = SUM_W'((64'(1) << (width - 1)) - 64'(1));
    low  = -high - SUM_W'(1);
    if (signed'(value) > high) begin
      return high;
    end else if (signed'(value) < low) begin
      return low;
    end
    return value;
  endfunction

  logic                                       update_q;
  logic [FIR_TAPS_MAX-1:0][   TAP_STEP_W-1:0] step_tap_q;
  logic [FIR_TAPS_MAX-1:0]                    round_tap_q;
  logic [ TARGET_TAPS-1:1][TARGET_STEP_W-1:0] step_target_q;
  logic [ TARGET_TAPS-1:1]                    round_target_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_q <= 1'b0;
    end else begin
      update_q <= sum_last_q && !seq_rx_start;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_last_q) begin
      for (int k = 0; k < FIR_TAPS_MAX; k++) begin
        step_tap_q[k]  <= TAP_STEP_W'(saturate(shift_down(sum_tap[k], tap_mu), TAP_STEP_W));
        round_tap_q[k] <= round_bit(sum_tap[k], tap_mu);
      end
      for (int j = 1; j < TARGET_TAPS; j++) begin
        step_target_q[j] <= TARGET_STEP_W'(saturate(
            shift_down(SUM_W'(signed'(sum_target_q[j])), target_mu), TARGET_STEP_W
        ));
        round_target_q[j] <= round_bit(SUM_W'(signed'(sum_target_q[j])), target_mu);
      end
    end
  end

  // Working taps and target
  logic                                       reload_taps;
  logic                                       reload_target;
  logic                                       tap_update;
  logic                                       target_update;
  logic [FIR_TAPS_MAX-1:0][        TAP_W-1:0] tap_q;
  logic [FIR_TAPS_MAX-1:0][        TAP_W-1:0] tap_next;
  logic [ TARGET_TAPS-1:0][WORK_TARGET_W-1:0] target_q;
  logic [ TARGET_TAPS-1:0][WORK_TARGET_W-1:0] target_work_next;

  assign reload_taps = seq_rx_start && !(tap_enable && carry);
  assign reload_target = seq_rx_start && !(target_enable && carry);
  assign tap_update = update_q && !seq_rx_start && tap_enable && !tap_freeze;
  assign target_update = update_q && !seq_rx_start && target_enable && !target_freeze;

  // H - step - round, as H + ~step + !round. The adder is split in halves and
  // the upper half is formed for both carries, because one carry chain of 26
  // bits with the saturation behind it does not fit the channel clock at 16 taps.
  function automatic logic [TAP_W-1:0] tap_step(
      input logic [TAP_W-1:0] value, input logic [TAP_STEP_W-1:0] step, input logic round);
    logic [TAP_MOVE_W-1:0] left;
    logic [TAP_MOVE_W-1:0] right;
    logic [   TAP_SPLIT:0] low;
    logic [ TAP_UPPER-1:0] upper_carry;
    logic [ TAP_UPPER-1:0] upper_plain;
    logic [TAP_MOVE_W-1:0] moved;
    left = TAP_MOVE_W'(signed'(value));
    right = ~TAP_MOVE_W'(signed'(step));
    low = {1'b0, left[TAP_SPLIT-1:0]} + {1'b0, right[TAP_SPLIT-1:0]} + (TAP_SPLIT + 1)'(!round);
    upper_plain = left[TAP_MOVE_W-1:TAP_SPLIT] + right[TAP_MOVE_W-1:TAP_SPLIT];
    upper_carry = left[TAP_MOVE_W-1:TAP_SPLIT] + right[TAP_MOVE_W-1:TAP_SPLIT] + TAP_UPPER'(1);
    moved = {low[TAP_SPLIT] ? upper_carry : upper_plain, low[TAP_SPLIT-1:0]};
    return TAP_W'(saturate(SUM_W'(signed'(moved)), TAP_W));
  endfunction

  function automatic logic [WORK_TARGET_W-1:0] target_step(input logic [WORK_TARGET_W-1:0] value,
                                                           input logic [TARGET_STEP_W-1:0] step,
                                                           input logic round);
    logic [TARGET_MOVE_W-1:0] moved;
    moved = TARGET_MOVE_W'(signed'(value)) + TARGET_MOVE_W'(signed'(step)) + TARGET_MOVE_W'(round);
    return WORK_TARGET_W'(saturate(SUM_W'(signed'(moved)), WORK_TARGET_W));
  endfunction

  always_comb begin
    for (int k = 0; k < FIR_TAPS_MAX; k++) begin
      if (reload_taps) begin
        tap_next[k] = {profile_tap[k], TAP_FRACTION'(0)};
      end else if (tap_write[k]) begin
        tap_next[k] = {tap_write_value, TAP_FRACTION'(0)};
      end else if (tap_update && k < FIR_TAPS) begin
        tap_next[k] = tap_step(tap_q[k], step_tap_q[k], round_tap_q[k]);
      end else begin
        tap_next[k] = tap_q[k];
      end
    end
    for (int j = 0; j < TARGET_TAPS; j++) begin
      if (reload_target) begin
        target_work_next[j] = {profile_target[j], TARGET_FRACTION'(0)};
      end else if (target_write[j]) begin
        target_work_next[j] = {target_write_value[j], TARGET_FRACTION'(0)};
      end else if (target_update && j > 0) begin
        target_work_next[j] = target_step(target_q[j], step_target_q[j], round_target_q[j]);
      end else begin
        target_work_next[j] = target_q[j];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < FIR_TAPS_MAX; k++) begin
        tap_q[k] <= {FIR_NOMINAL_TAPS[FIR_TAPS-FIR_TAPS_MIN][k], TAP_FRACTION'(0)};
      end
      for (int j = 0; j < TARGET_TAPS; j++) begin
        target_q[j] <= {TARGET_RESET[j], TARGET_FRACTION'(0)};
      end
    end else begin
      tap_q <= tap_next;
      target_q <= target_work_next;
    end
  end

  always_comb begin
    for (int k = 0; k < FIR_TAPS_MAX; k++) begin
      tap[k] = tap_q[k][TAP_W-1:TAP_FRACTION];
    end
    for (int j = 0; j < TARGET_TAPS; j++) begin
      target[j] = target_q[j][WORK_TARGET_W-1:TARGET_FRACTION];
      target_next[j] = target_work_next[j][WORK_TARGET_W-1:TARGET_FRACTION];
    end
  end

  // Taps to the front end
  logic                                    tap_push;
  logic                                    fe_tap_valid_q;
  logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] fe_tap_q;

  assign tap_push = tap_enable && (seq_rx_start || tap_write != '0 || tap_update);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_tap_valid_q <= 1'b0;
      fe_tap_q <= '0;
    end else begin
      fe_tap_valid_q <= tap_push;
      if (tap_push) begin
        for (int k = 0; k < FIR_TAPS_MAX; k++) begin
          fe_tap_q[k] <= tap_next[k][TAP_W-1:TAP_FRACTION];
        end
      end
    end
  end

  assign adapt_fe_tap_valid = fe_tap_valid_q;
  assign adapt_fe_tap = fe_tap_q;

  // Target to the read path, changed only between sectors
  logic                                 open_q;
  logic                                 apply_q;
  logic [TARGET_TAPS-1:0][TARGET_W-1:0] rx_target_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (seq_rx_start) begin
      open_q <= 1'b1;
    end else if (!read_gate && !replay_busy) begin
      open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_q <= 1'b0;
      rx_target_q <= TARGET_RESET;
    end else if (!open_q && !seq_rx_start) begin
      apply_q <= target_enable;
      rx_target_q <= target_next;
    end
  end

  assign sector_open = open_q;
  assign adapt_rx_target_apply = apply_q;
  assign adapt_rx_target = rx_target_q;

  // Windows in the current run
  logic [WINDOWS_W-1:0] windows_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      windows_q <= '0;
    end else if (seq_rx_start) begin
      windows_q <= '0;
    end else if (sum_last_q && windows_q != '1) begin
      windows_q <= windows_q + 1'b1;
    end
  end

  assign windows = windows_q;

endmodule
