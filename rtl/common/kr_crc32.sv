// zlib CRC-32 over 128 more bits, bit 0 of the data first, split into its two
// linear parts: the register advanced over 128 zero bits, and the data's own
// term from a zero register. The next register is the XOR of both, so a user
// can compute the data term a cycle ahead. Both maps are built as matrices at
// elaboration because the bit-serial form synthesizes to a 40-deep XOR chain.
module kr_crc32 (
    input  logic [ 31:0] crc,
    input  logic [127:0] data,
    output logic [ 31:0] crc_shifted,
    output logic [ 31:0] data_term
);

  localparam int unsigned CRC_BITS = 32;
  localparam int unsigned DATA_BITS = 128;
  localparam logic [CRC_BITS-1:0] POLY_REFLECTED = 32'hEDB8_8320;

  typedef logic [CRC_BITS-1:0][CRC_BITS-1:0] state_matrix_t;
  typedef logic [CRC_BITS-1:0][DATA_BITS-1:0] data_matrix_t;

  // Bit-serial reference
  function automatic logic [CRC_BITS-1:0] serial(input logic [CRC_BITS-1:0] start,
                                                 input logic [DATA_BITS-1:0] bits);
    logic [CRC_BITS-1:0] value;
    logic feedback;
    value = start;
    for (int k = 0; k < DATA_BITS; k++) begin
      feedback = value[0] ^ bits[k];
      value = (value >> 1) ^ ({CRC_BITS{feedback}} & POLY_REFLECTED);
    end
    return value;
  endfunction

  // Row i selects the inputs that feed output bit i
  function automatic state_matrix_t state_rows();
    state_matrix_t rows;
    logic [CRC_BITS-1:0] column;
    rows = '0;
    for (int j = 0; j < CRC_BITS; j++) begin
      column = serial(CRC_BITS'(1) << j, '0);
      for (int i = 0; i < CRC_BITS; i++) begin
        rows[i][j] = column[i];
      end
    end
    return rows;
  endfunction

  function automatic data_matrix_t data_rows();
    data_matrix_t rows;
    logic [CRC_BITS-1:0] column;
    rows = '0;
    for (int k = 0; k < DATA_BITS; k++) begin
      column = serial('0, DATA_BITS'(1) << k);
      for (int i = 0; i < CRC_BITS; i++) begin
        rows[i][k] = column[i];
      end
    end
    return rows;
  endfunction

  localparam state_matrix_t STATE_ROWS = state_rows();
  localparam data_matrix_t DATA_ROWS = data_rows();

  always_comb begin
    for (int i = 0; i < CRC_BITS; i++) begin
      crc_shifted[i] = ^(crc & STATE_ROWS[i]);
      data_term[i]   = ^(data & DATA_ROWS[i]);
    end
  end

endmodule
