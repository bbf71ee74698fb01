// CRC-32 (zlib) over one 128-bit beat per cycle. The beat's term gets a pipeline
// stage of its own and the feedback loop keeps only the state term, so the state
// follows the beats one cycle late.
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

  logic [CRC_W-1:0] state_q;
  logic [CRC_W-1:0] data_term_q;
  logic update_q;
  logic [CRC_W-1:0] state_shifted;
  logic [CRC_W-1:0] data_term;

  kr_crc32 u_crc32 (
      .crc        (state_q),
      .data       (data),
      .crc_shifted(state_shifted),
      .data_term  (data_term)
  );

  always_ff @(posedge clk) begin
    if (update) begin
      data_term_q <= data_term;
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
        state_q <= state_shifted ^ data_term_q;
      end
    end
  end

  assign crc = ~state_q;

endmodule
