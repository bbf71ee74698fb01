// CRC-32 (zlib) over one 128-bit beat per cycle.
// The update is linear, so we write it as two constant matrices and let each output bit be
// one balanced XOR tree. The beat's term gets a pipeline stage of its own and the feedback
// loop keeps only the state term, so the state follows the beats one cycle late.
module kr_wrf_crc
  import kr_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              clear,
    input  logic              update,
    input  logic [AXIS_W-1:0] data,
    output logic [ CRC_W-1:0] crc
);

  localparam logic [CRC_W-1:0] POLY_REFLECTED = 32'hEDB8_8320;

  typedef logic [CRC_W-1:0][CRC_W-1:0] state_matrix_t;
  typedef logic [CRC_W-1:0][AXIS_W-1:0] data_matrix_t;

  // Reflected CRC, so payload bit 0 (bit 0 of byte 0) goes in first
  function automatic logic [CRC_W-1:0] crc_step(input logic [CRC_W-1:0] state,
                                                input logic [AXIS_W-1:0] beat);
    logic [CRC_W-1:0] value;
    logic feedback;
    value = state;
    for (int i = 0; i < int'(AXIS_W); i++) begin
      feedback = value[0] ^ beat[i];
      value = value >> 1;
      if (feedback) value = value ^ POLY_REFLECTED;
    end
    return value;
  endfunction

  // Row j lists the inputs that output bit j depends on
  function automatic state_matrix_t state_matrix();
    state_matrix_t rows;
    logic [CRC_W-1:0] column;
    rows = '0;
    for (int i = 0; i < int'(CRC_W); i++) begin
      column = crc_step(CRC_W'(1) << i, '0);
      for (int j = 0; j < int'(CRC_W); j++) rows[j][i] = column[j];
    end
    return rows;
  endfunction

  function automatic data_matrix_t data_matrix();
    data_matrix_t rows;
    logic [CRC_W-1:0] column;
    rows = '0;
    for (int i = 0; i < int'(AXIS_W); i++) begin
      column = crc_step('0, AXIS_W'(1) << i);
      for (int j = 0; j < int'(CRC_W); j++) rows[j][i] = column[j];
    end
    return rows;
  endfunction

  localparam state_matrix_t STATE_ROWS = state_matrix();
  localparam data_matrix_t DATA_ROWS = data_matrix();

  logic [CRC_W-1:0] state_q;
  logic [CRC_W-1:0] data_term_q;
  logic update_q;

  always_ff @(posedge clk) begin
    if (update) begin
      for (int j = 0; j < int'(CRC_W); j++) data_term_q[j] <= ^(data & DATA_ROWS[j]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_q <= 1'b0;
      state_q  <= '1;
    end else begin
      update_q <= update && !clear;
      if (clear) begin
        state_q <= '1;
      end else if (update_q) begin
        for (int j = 0; j < int'(CRC_W); j++) begin
          state_q[j] <= ^(state_q & STATE_ROWS[j]) ^ data_term_q[j];
        end
      end
    end
  end

  assign crc = ~state_q;

endmodule
