// Phase interpolator model: unwrapped PI steps with the interpolator latency
module kr_pi_model
  import kr_pkg::*;
#(
    parameter int unsigned LATENCY = 6,
    parameter int unsigned STEP_LIMIT = 16
) (
    input logic clk_ch,
    input logic [PI_W-1:0] pi_code,
    // Steps in force for the ADC word driven at the current edge, which are
    // those of the code sampled LATENCY edges earlier
    output longint pi_steps
);

  localparam int CODES = 1 << PI_W;

  // verilator lint_off PROCASSINIT
  // a model without reset starts from its declared state
  longint steps_history[LATENCY] = '{default: 0};
  longint steps_now = 0;
  logic [PI_W-1:0] code_last = '0;
  bit code_seen = 1'b0;
  int large_steps = 0;
  // verilator lint_on PROCASSINIT

  // Set by the testbench while a channel reset may return the code to 0 in one step
  bit reset_step_allowed = 1'b0;

  function automatic int code_delta(input logic [PI_W-1:0] code, input logic [PI_W-1:0] last);
    int delta;
    delta = (int'(code) - int'(last) + CODES / 2) % CODES;
    if (delta < 0) delta += CODES;
    return delta - CODES / 2;
  endfunction

  // Unknown codes, as during the block's reset, hold the last known one
  always @(posedge clk_ch) begin
    longint steps_next;
    steps_next = steps_now;
    if (!$isunknown(pi_code)) begin
      if (code_seen) begin
        int delta;
        delta = code_delta(pi_code, code_last);
        if (STEP_LIMIT > 0 && (delta > int'(STEP_LIMIT) || delta < -int'(STEP_LIMIT)) &&
            !(reset_step_allowed && pi_code == '0)) begin
          large_steps <= large_steps + 1;
          $error("pi_code moved by %0d codes in one cycle (%0d to %0d), more than %0d", delta,
                 code_last, pi_code, STEP_LIMIT);
        end
        steps_next = steps_now + longint'(delta);
      end else begin
        steps_next = longint'(pi_code);
      end
      code_last <= pi_code;
      code_seen <= 1'b1;
    end
    steps_now <= steps_next;
    for (int i = LATENCY - 1; i > 0; i--) steps_history[i] <= steps_history[i-1];
    steps_history[0] <= steps_next;
  end

  assign pi_steps = steps_history[LATENCY-1];

endmodule
