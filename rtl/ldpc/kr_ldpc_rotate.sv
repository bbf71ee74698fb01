// Barrel rotator over the 192 lanes of a circulant, two pipeline stages
module kr_ldpc_rotate
  import kr_pkg::*;
#(
    parameter int unsigned WIDTH = 8
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  logic [          7:0]            in_amount,
    input  logic [CIRC_BITS-1:0][WIDTH-1:0] in_data,
    output logic [CIRC_BITS-1:0][WIDTH-1:0] out_data
);

  // Lane i of the output takes lane (i + amount) mod 192 of the input. The
  // amount is split into eight rotations by powers of two, four per stage.

  logic                            mid_valid_q;
  logic [          3:0]            mid_amount_q;
  logic [CIRC_BITS-1:0][WIDTH-1:0] mid_data_q;
  logic [CIRC_BITS-1:0][WIDTH-1:0] low_rotated;
  logic [CIRC_BITS-1:0][WIDTH-1:0] high_rotated;

  function automatic logic [CIRC_BITS-1:0][WIDTH-1:0] rotate_by(
      input logic [CIRC_BITS-1:0][WIDTH-1:0] data, input int unsigned step);
    logic [CIRC_BITS-1:0][WIDTH-1:0] result;
    for (int unsigned lane = 0; lane < CIRC_BITS; lane++) begin
      result[lane] = data[(lane+step)%CIRC_BITS];
    end
    return result;
  endfunction

  // Low stage: 1, 2, 4, 8
  always_comb begin
    low_rotated = in_data;
    for (int unsigned level = 0; level < 4; level++) begin
      if (in_amount[level]) begin
        low_rotated = rotate_by(low_rotated, 1 << level);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_valid_q <= 1'b0;
    end else begin
      mid_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mid_amount_q <= in_amount[7:4];
      mid_data_q   <= low_rotated;
    end
  end

  // High stage: 16, 32, 64, 128
  always_comb begin
    high_rotated = mid_data_q;
    for (int unsigned level = 0; level < 4; level++) begin
      if (mid_amount_q[level]) begin
        high_rotated = rotate_by(high_rotated, 16 << level);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mid_valid_q) begin
      out_data <= high_rotated;
    end
  end

endmodule
