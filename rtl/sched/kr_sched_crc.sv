// zlib CRC-32 register after 128 more bits, bit 0 of the data first
module kr_sched_crc (
    input  logic [ 31:0] crc,
    input  logic [127:0] data,
    output logic [ 31:0] crc_next
);

  localparam logic [31:0] POLY_REFLECTED = 32'hEDB8_8320;

  always_comb begin
    logic [31:0] value;
    logic feedback;
    value = crc;
    for (int k = 0; k < 128; k++) begin
      feedback = value[0] ^ data[k];
      value = value >> 1;
      if (feedback) begin
        value = value ^ POLY_REFLECTED;
      end
    end
    crc_next = value;
  end

endmodule
