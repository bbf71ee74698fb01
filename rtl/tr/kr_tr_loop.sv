// Second-order timing loop, phase accumulator and PI code slew
//
// The phase accumulator holds the wanted PI code in 1/4096 codes, modulo 512
// codes, and moves by the integrator every cycle. Each phase error is first
// turned into the error that the present code would see: we add what the code
// has moved since the detected word was sampled, take off the integrator ramp
// over that delay and take off the corrections still in the loop pipeline.
// The correction is applied two cycles later. Acquisition loads the
// accumulator with its target, placed at a bit centre that the first loads
// choose, and the PI code follows the accumulator by at most 16 codes a cycle.
module kr_tr_loop
  import kr_pkg::*;
#(
    parameter int unsigned PD_W = 10,
    parameter int unsigned PI_LATENCY = 6,
    parameter int unsigned TRK_DELAY = 25,
    parameter int unsigned FREQ_LIMIT = 10240
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   loop_sync,
    input  logic                   loop_freeze,
    input  logic                   loop_run,
    input  logic        [     3:0] kp_shift,
    input  logic        [     3:0] ki_shift,
    input  logic                   pd_valid,
    input  logic signed [PD_W-1:0] pd_error,
    input  logic                   phase_load,
    input  logic        [    20:0] phase_target,
    input  logic                   phase_choose,
    input  logic                   kick,
    input  logic                   integ_load,
    input  logic signed [    23:0] integ_value,
    output logic signed [    17:0] integrator,
    output logic                   integ_at_limit,
    output logic        [PI_W+1:0] code_lookup,
    output logic        [PI_W+1:0] code_table,
    output logic        [PI_W-1:0] pi_code
);

  localparam int unsigned FRACTION = 12;
  localparam int unsigned CODE_W = PI_W + 2;
  localparam int unsigned PHASE_W = CODE_W + FRACTION;
  localparam int unsigned WRAP_W = PI_W + FRACTION;
  localparam int unsigned INTEG_W = 18;
  localparam int unsigned ERROR_W = PHASE_W + 2;
  localparam int unsigned DELAY_W = 6;
  localparam int unsigned CODE_TO_WORD = PI_LATENCY + 1;
  localparam int unsigned HISTORY = TRK_DELAY > CODE_TO_WORD + 1 ? TRK_DELAY : CODE_TO_WORD + 1;
  localparam int unsigned VALUE_W = 24;
  localparam logic signed [CODE_W-1:0] SLEW_MAX = 16;
  localparam int unsigned KICK_CODES = 64;
  localparam logic signed [INTEG_W-1:0] INTEG_MAX = INTEG_W'(FREQ_LIMIT);
  localparam logic signed [INTEG_W-1:0] INTEG_MIN = -INTEG_MAX;
  localparam logic signed [VALUE_W-1:0] VALUE_MAX = VALUE_W'(FREQ_LIMIT);
  localparam logic signed [VALUE_W-1:0] VALUE_MIN = -VALUE_MAX;

  // One error on its way through the loop pipeline, with its own gains
  typedef struct packed {
    logic signed [ERROR_W-1:0] error;
    logic [3:0]                kp_shift;
    logic [3:0]                ki_shift;
  } stage_t;

  logic [PHASE_W-1:0] phase_q;
  logic [PHASE_W-1:0] phase_d;
  logic [PHASE_W-1:0] centre_q;
  logic [PHASE_W-1:0] centre_d;
  logic [PHASE_W-1:0] ahead;
  logic signed [INTEG_W-1:0] integ_q;
  logic signed [INTEG_W-1:0] integ_d;
  logic [CODE_W-1:0] code_q;
  logic [CODE_W-1:0] code_d;
  logic [HISTORY-1:0][CODE_W-1:0] code_history_q;
  logic [CODE_W-1:0] code_effective;
  logic [DELAY_W-1:0] delay;
  stage_t stage_d;
  stage_t stage_b_q;
  logic stage_d_valid;
  logic stage_b_valid_q;
  logic stage_c_valid_q;
  logic [DELAY_W-1:0] delay_b_q;
  logic signed [ERROR_W-1:0] proportional_b;
  logic signed [ERROR_W-1:0] integral_b;
  logic signed [ERROR_W-1:0] pending_kp_b;
  logic signed [ERROR_W-1:0] pending_ki_b;
  logic signed [ERROR_W-1:0] pending_c_q;
  logic signed [ERROR_W-1:0] pending_c;
  // verilator lint_off UNUSEDSIGNAL
  // The terms are applied modulo the accumulator and integrator widths
  logic signed [ERROR_W-1:0] proportional_q;
  logic signed [ERROR_W-1:0] integral_q;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [INTEG_W:0] integ_sum;
  logic signed [CODE_W-1:0] slew;
  logic pipeline_clear;

  // The code that moved a word, seen one cycle before the word and one
  // cycle after it
  assign delay = DELAY_W'(TRK_DELAY);
  assign code_effective = code_history_q[TRK_DELAY-1];
  assign code_lookup = code_history_q[CODE_TO_WORD-2];
  assign code_table = code_history_q[CODE_TO_WORD];

  // Gain terms of an error, in 1/4096 codes. A stage holds its own shifts.
  function automatic logic signed [ERROR_W-1:0] scaled(input logic signed [ERROR_W-1:0] error,
                                                       input logic [3:0] shift);
    return (error <<< 2) >>> shift;
  endfunction

  // Pending corrections: an error formed one cycle ago has not moved the
  // accumulator yet and is worth kp + ki of the error now, one formed two
  // cycles ago kp + 2 ki. Taking them off keeps the loop from counting an
  // error three times when the errors come every cycle.
  assign proportional_b = scaled(stage_b_q.error, stage_b_q.kp_shift);
  assign integral_b = scaled(stage_b_q.error, stage_b_q.ki_shift);
  assign pending_kp_b = stage_b_valid_q ? proportional_b : '0;
  assign pending_ki_b = stage_b_valid_q ? integral_b : '0;
  // The older one is formed a cycle ahead, off the critical error sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_c_q <= '0;
    end else begin
      pending_c_q <= stage_b_valid_q && !pipeline_clear ? proportional_b + (integral_b <<< 1) : '0;
    end
  end

  assign pending_c = pending_c_q;

  // Error now
  always_comb begin
    logic [PHASE_W-1:0] moved;
    logic signed [ERROR_W-1:0] error;
    moved = phase_q - {code_effective, FRACTION'(0)};
    // One sum, so that the newest pending terms enter its adder tree last
    error = (ERROR_W'(pd_error) <<< (FRACTION - 2)) + ERROR_W'(signed'(moved)) -
        ERROR_W'(integ_q) * ERROR_W'(delay) - pending_c - pending_kp_b - pending_ki_b;
    stage_d.error = error;
    stage_d.kp_shift = kp_shift;
    stage_d.ki_shift = ki_shift;
  end

  assign stage_d_valid  = pd_valid & !pipeline_clear;

  assign pipeline_clear = loop_sync | loop_freeze | phase_load | kick | !loop_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_b_valid_q <= 1'b0;
      stage_c_valid_q <= 1'b0;
    end else begin
      stage_b_valid_q <= stage_d_valid;
      stage_c_valid_q <= stage_b_valid_q & !pipeline_clear;
    end
  end

  always_ff @(posedge clk) begin
    stage_b_q <= stage_d;
    delay_b_q <= delay;
  end

  // Accumulator term: the error moves the phase at the detected word by kp
  // and the frequency by ki, and the frequency step also counts over the
  // delay and the three cycles until the accumulator holds it
  always_ff @(posedge clk) begin
    proportional_q <= proportional_b + integral_b * ERROR_W'(delay_b_q + DELAY_W'(3));
    integral_q     <= integral_b;
  end

  // Integrator and phase accumulator. The accumulator is formed as its
  // distance ahead of the code, so that the slew takes one adder after it.
  // A choosing load moves the target by whole bits to the centre nearest to
  // the code and keeps that move for the later loads.
  always_comb begin
    logic [PHASE_W-1:0] placed;
    ahead     = phase_q - {code_q, FRACTION'(0)};
    centre_d  = centre_q;
    integ_d   = integ_q;
    integ_sum = '0;
    placed    = phase_target + centre_q;
    if (loop_sync) begin
      ahead    = '0;
      centre_d = '0;
      integ_d  = '0;
    end else if (!loop_freeze) begin
      if (phase_load) begin
        ahead = placed - {code_q, FRACTION'(0)};
        if (phase_choose) begin
          ahead = PHASE_W'(signed'(ahead[WRAP_W-1:0]));
          centre_d = {code_q, FRACTION'(0)} + ahead - phase_target;
        end
      end else begin
        ahead = phase_q + PHASE_W'(integ_q) - {code_q, FRACTION'(0)};
        if (stage_c_valid_q && loop_run) begin
          ahead     = ahead - PHASE_W'(proportional_q);
          integ_sum = (INTEG_W + 1)'(integ_q) - (INTEG_W + 1)'(integral_q);
          if (integ_sum > (INTEG_W + 1)'(INTEG_MAX)) integ_d = INTEG_MAX;
          else if (integ_sum < (INTEG_W + 1)'(INTEG_MIN)) integ_d = INTEG_MIN;
          else integ_d = integ_sum[INTEG_W-1:0];
        end
        if (kick) ahead = ahead + PHASE_W'(KICK_CODES << FRACTION);
      end
      if (integ_load) begin
        if (integ_value > VALUE_MAX) integ_d = INTEG_MAX;
        else if (integ_value < VALUE_MIN) integ_d = INTEG_MIN;
        else integ_d = INTEG_W'(integ_value);
      end
    end
    phase_d = {code_q, FRACTION'(0)} + ahead;
  end

  // Slew-limited code, rounded half up
  always_comb begin
    slew = signed'(ahead[PHASE_W-1:FRACTION] + CODE_W'(ahead[FRACTION-1]));
    if (slew > SLEW_MAX) slew = SLEW_MAX;
    else if (slew < -SLEW_MAX) slew = -SLEW_MAX;
    code_d = loop_freeze || loop_sync ? code_q : code_q + CODE_W'(slew);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q        <= '0;
      centre_q       <= '0;
      integ_q        <= '0;
      code_q         <= '0;
      code_history_q <= '0;
    end else begin
      phase_q        <= phase_d;
      centre_q       <= centre_d;
      integ_q        <= integ_d;
      code_q         <= code_d;
      code_history_q <= {code_history_q[HISTORY-2:0], code_q};
    end
  end

  assign pi_code = code_q[PI_W-1:0];
  assign integrator = integ_q;
  assign integ_at_limit = integ_q == INTEG_MAX || integ_q == INTEG_MIN;

endmodule
