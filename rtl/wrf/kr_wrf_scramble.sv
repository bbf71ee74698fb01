// Scrambler LFSR stepped 128 bits per beat.
// The mask and the next state are linear in the state, so we keep them as constant
// matrices and build each bit as one balanced XOR tree.
module kr_wrf_scramble
  import kr_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              load,
    input  logic [LFSR_W-1:0] seed,
    input  logic              advance,
    output logic [AXIS_W-1:0] mask
);

  typedef logic [AXIS_W-1:0][LFSR_W-1:0] mask_matrix_t;
  typedef logic [LFSR_W-1:0][LFSR_W-1:0] next_matrix_t;

  // Bit i of the mask is the output after i steps
  function automatic mask_matrix_t mask_matrix();
    mask_matrix_t rows;
    logic [LFSR_W-1:0] state;
    rows = '0;
    for (int b = 0; b < int'(LFSR_W); b++) begin
      state = LFSR_W'(1) << b;
      for (int i = 0; i < int'(AXIS_W); i++) begin
        rows[i][b] = state[LFSR_W-1];
        state = lfsr_step(state);
      end
    end
    return rows;
  endfunction

  function automatic next_matrix_t next_matrix();
    next_matrix_t rows;
    logic [LFSR_W-1:0] state;
    rows = '0;
    for (int b = 0; b < int'(LFSR_W); b++) begin
      state = LFSR_W'(1) << b;
      for (int i = 0; i < int'(AXIS_W); i++) state = lfsr_step(state);
      for (int j = 0; j < int'(LFSR_W); j++) rows[j][b] = state[j];
    end
    return rows;
  endfunction

  localparam mask_matrix_t MASK_ROWS = mask_matrix();
  localparam next_matrix_t NEXT_ROWS = next_matrix();

  logic [LFSR_W-1:0] state_q;

  always_comb begin
    for (int i = 0; i < int'(AXIS_W); i++) mask[i] = ^(state_q & MASK_ROWS[i]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEED_ZERO_SUBSTITUTE;
    end else if (load) begin
      state_q <= seed;
    end else if (advance) begin
      for (int j = 0; j < int'(LFSR_W); j++) state_q[j] <= ^(state_q & NEXT_ROWS[j]);
    end
  end

endmodule
