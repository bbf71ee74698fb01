// Latch-based clock gate, behavioral model of the ICG cell
module kr_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic clk_gated
);

  logic enable_latch;

  always_latch begin
    if (!clk) begin
      enable_latch = enable | test_enable;
    end
  end

  assign clk_gated = clk & enable_latch;

endmodule
