// Precompensation codes and the write driver output flops
module kr_wrf_precomp
  import kr_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      port_rst_n,
    input  logic [PRECOMP_ENTRIES-1:0][PRECOMP_W-1:0] table_codes,
    input  logic [          LANES-1:0]                word,
    input  logic                                      word_valid,
    input  logic                                      cut,
    output logic [          LANES-1:0]                write_nrz,
    output logic [          LANES-1:0][PRECOMP_W-1:0] write_precomp,
    output logic                                      out_valid
);

  localparam int unsigned INDEX_W = $clog2(PRECOMP_ENTRIES);

  logic [LANES-1:0] current_q;
  logic [1:0] previous_q;
  logic current_valid_q;
  logic [LANES-1:0] nrz_q;
  logic [LANES-1:0] transition_q;
  logic [LANES-1:0][INDEX_W-1:0] index_q;
  logic nrz_valid_q;

  // Pattern window per lane, bits k-2 to k+1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q       <= '0;
      previous_q      <= '0;
      current_valid_q <= 1'b0;
      nrz_q           <= '0;
      transition_q    <= '0;
      index_q         <= '0;
      nrz_valid_q     <= 1'b0;
    end else if (cut) begin
      current_q       <= '0;
      previous_q      <= '0;
      current_valid_q <= 1'b0;
      nrz_q           <= '0;
      transition_q    <= '0;
      index_q         <= '0;
      nrz_valid_q     <= 1'b0;
    end else begin
      logic [LANES+2:0] bits;
      bits = {word[0], current_q, previous_q};
      current_q       <= word;
      previous_q      <= current_q[LANES-1:LANES-2];
      current_valid_q <= word_valid;
      nrz_q           <= current_q;
      nrz_valid_q     <= current_valid_q;
      for (int i = 0; i < int'(LANES); i++) begin
        transition_q[i] <= bits[i+2] != bits[i+1];
        index_q[i]      <= precomp_index(bits[i], bits[i+1], bits[i+2], bits[i+3]);
      end
    end
  end

  // The output flops clear on the port reset, which the raw channel reset
  // asserts at once, so the driver stops without waiting for the core reset.
  // The port reset covers the whole core reset and is released with it, so
  // the core reset never clears a flop above while these sample it, and the
  // outputs stay at zero until the next sector starts.
  always_ff @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      write_nrz     <= '0;
      write_precomp <= '0;
      out_valid     <= 1'b0;
    end else begin
      for (int i = 0; i < int'(LANES); i++) begin
        write_nrz[i]     <= nrz_q[i] && !cut;
        write_precomp[i] <= (transition_q[i] && !cut) ? table_codes[index_q[i]] : '0;
      end
      out_valid <= nrz_valid_q && !cut;
    end
  end

endmodule
