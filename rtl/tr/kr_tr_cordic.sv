// Vectoring CORDIC: angle of (x, y) in quarter PI codes, 512 codes a turn
//
// Three register stages, one vector a cycle: the pre-rotation into the right
// half plane with iteration 0, then iterations 1 to 3 and 4 to 6. Iterations
// 7 to 10 are combinational at the output, because the acquisition fit and the
// PI code take the angle in the same cycle to keep the four-cycle path.
// The angle is carried in 1/64 codes, so a full turn is 2^15, and rounded to
// quarter codes at the output. The CORDIC gain does not matter because only
// the angle is used.
module kr_tr_cordic
  import kr_pkg::*;
#(
    parameter int unsigned IN_W = 10
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   in_valid,
    input  logic signed [IN_W-1:0] in_x,
    input  logic signed [IN_W-1:0] in_y,
    output logic                   out_valid,
    output logic        [    10:0] out_angle
);

  localparam int unsigned GUARD = 3;
  localparam int unsigned VEC_W = IN_W + 2 + GUARD;
  localparam int unsigned ANG_W = 15;
  localparam int unsigned ITERATIONS = 11;
  localparam int unsigned FIRST_SPLIT = 4;
  localparam int unsigned SECOND_SPLIT = 7;
  localparam int unsigned ROUND_SHIFT = 4;
  localparam logic [ANG_W-1:0] HALF_TURN = 15'h4000;

  // The rounding offset rides in the start angle, so the output is a plain
  // truncation and no adder follows the last iteration
  localparam logic [ANG_W-1:0] ROUND_OFFSET = 15'd8;

  // atan(2^-i) in 1/64 codes, 2^15 a turn
  localparam logic [ITERATIONS-1:0][ANG_W-1:0] ATAN_TABLE = {
    15'd5, 15'd10, 15'd20, 15'd41, 15'd81, 15'd163, 15'd326, 15'd649, 15'd1278, 15'd2418, 15'd4096
  };

  typedef struct packed {
    logic signed [VEC_W-1:0] x;
    logic signed [VEC_W-1:0] y;
    logic [ANG_W-1:0]        angle;
  } vector_t;

  function automatic vector_t rotate(input vector_t value, input int unsigned i);
    vector_t result;
    if (value.y < 0) begin
      result.x = value.x - (value.y >>> i);
      result.y = value.y + (value.x >>> i);
      result.angle = value.angle - ATAN_TABLE[i];
    end else begin
      result.x = value.x + (value.y >>> i);
      result.y = value.y - (value.x >>> i);
      result.angle = value.angle + ATAN_TABLE[i];
    end
    return result;
  endfunction

  vector_t stage0_d;
  vector_t stage1_d;
  vector_t stage2_d;
  vector_t stage3_d;
  vector_t stage0_q;
  vector_t stage1_q;
  vector_t stage2_q;
  logic [2:0] valid_q;

  // Pre-rotation into the right half plane and iteration 0. Both sums are
  // formed from the inputs directly and chosen by the input signs, so this
  // stage holds one adder after the correlation.
  always_comb begin
    logic signed [VEC_W-1:0] sum;
    logic signed [VEC_W-1:0] difference;
    sum = (VEC_W'(in_x) + VEC_W'(in_y)) <<< GUARD;
    difference = (VEC_W'(in_x) - VEC_W'(in_y)) <<< GUARD;
    if (in_x >= 0 && in_y >= 0) begin
      stage0_d.x = sum;
      stage0_d.y = -difference;
      stage0_d.angle = ROUND_OFFSET + ATAN_TABLE[0];
    end else if (in_x >= 0) begin
      stage0_d.x = difference;
      stage0_d.y = sum;
      stage0_d.angle = ROUND_OFFSET - ATAN_TABLE[0];
    end else if (in_y > 0) begin
      stage0_d.x = -difference;
      stage0_d.y = -sum;
      stage0_d.angle = HALF_TURN + ROUND_OFFSET - ATAN_TABLE[0];
    end else begin
      stage0_d.x = -sum;
      stage0_d.y = difference;
      stage0_d.angle = HALF_TURN + ROUND_OFFSET + ATAN_TABLE[0];
    end
  end

  // Iterations
  always_comb begin
    stage1_d = stage0_q;
    for (int unsigned i = 1; i < FIRST_SPLIT; i++) stage1_d = rotate(stage1_d, i);
    stage2_d = stage1_q;
    for (int unsigned i = FIRST_SPLIT; i < SECOND_SPLIT; i++) stage2_d = rotate(stage2_d, i);
    stage3_d = stage2_q;
    for (int unsigned i = SECOND_SPLIT; i < ITERATIONS; i++) stage3_d = rotate(stage3_d, i);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) stage0_q <= stage0_d;
    if (valid_q[0]) stage1_q <= stage1_d;
    if (valid_q[1]) stage2_q <= stage2_d;
  end

  // Quarter codes
  assign out_valid = valid_q[2];
  assign out_angle = 11'(stage3_d.angle >> ROUND_SHIFT);

endmodule
