// Scrambler sequence for 128 payload bits and the state after them
module kr_sched_descramble
  import kr_pkg::*;
(
    input  logic [LFSR_W-1:0] state,
    output logic [     127:0] mask,
    output logic [LFSR_W-1:0] state_next
);

  always_comb begin
    logic [LFSR_W-1:0] value;
    value = state;
    for (int k = 0; k < 128; k++) begin
      mask[k] = value[LFSR_W-1];
      value   = lfsr_step(value);
    end
    state_next = value;
  end

endmodule
