// Scrambler sequence for 128 payload bits and the state after them. Every
// output bit is a fixed XOR of state bits, so both maps are built as matrices
// at elaboration and each bit becomes one balanced XOR tree instead of the
// 128-step chain.
module kr_sched_descramble
  import kr_pkg::*;
(
    input  logic [LFSR_W-1:0] state,
    output logic [     127:0] mask,
    output logic [LFSR_W-1:0] state_next
);

  localparam int unsigned STEPS = 128;

  typedef logic [STEPS-1:0][LFSR_W-1:0] mask_matrix_t;
  typedef logic [LFSR_W-1:0][LFSR_W-1:0] state_matrix_t;

  // Row k selects the state bits that feed mask bit k
  function automatic mask_matrix_t mask_rows();
    mask_matrix_t rows;
    logic [LFSR_W-1:0] value;
    rows = '0;
    for (int j = 0; j < LFSR_W; j++) begin
      value = LFSR_W'(1) << j;
      for (int k = 0; k < STEPS; k++) begin
        rows[k][j] = value[LFSR_W-1];
        value = lfsr_step(value);
      end
    end
    return rows;
  endfunction

  // Row i selects the state bits that feed bit i of the state after 128 steps
  function automatic state_matrix_t jump_rows();
    state_matrix_t rows;
    logic [LFSR_W-1:0] value;
    rows = '0;
    for (int j = 0; j < LFSR_W; j++) begin
      value = LFSR_W'(1) << j;
      for (int k = 0; k < STEPS; k++) begin
        value = lfsr_step(value);
      end
      for (int i = 0; i < LFSR_W; i++) begin
        rows[i][j] = value[i];
      end
    end
    return rows;
  endfunction

  localparam mask_matrix_t MASK_ROWS = mask_rows();
  localparam state_matrix_t JUMP_ROWS = jump_rows();

  always_comb begin
    for (int k = 0; k < STEPS; k++) begin
      mask[k] = ^(state & MASK_ROWS[k]);
    end
    for (int i = 0; i < LFSR_W; i++) begin
      state_next[i] = ^(state & JUMP_ROWS[i]);
    end
  end

endmodule
