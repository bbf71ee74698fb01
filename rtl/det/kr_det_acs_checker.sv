// Assertions for kr_det_acs
module kr_det_acs_checker #(
    parameter int unsigned STATES     = 16,
    parameter int unsigned METRIC_W   = 12,
    parameter int unsigned SPREAD_MAX = 1524
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [STATES-1:0][METRIC_W-1:0] metric_q
);

  // Spread of the metrics as true integers, read relative to state 0. A spread
  // of 2^(METRIC_W-1) or more would alias and is beyond what this can see.
  function automatic int spread(input logic [STATES-1:0][METRIC_W-1:0] metric);
    int lowest;
    int highest;
    lowest  = 0;
    highest = 0;
    for (int s = 1; s < STATES; s++) begin
      logic signed [METRIC_W-1:0] relative;
      relative = metric[s] - metric[0];
      if (int'(relative) < lowest) lowest = int'(relative);
      if (int'(relative) > highest) highest = int'(relative);
    end
    return highest - lowest;
  endfunction

  // Assertions sample the reset that the design uses asynchronously
  // verilator lint_off SYNCASYNCNET

  a_spread_bound :
  assert property (@(posedge clk) disable iff (!rst_n) spread(metric_q) <= int'(SPREAD_MAX))
  else $error("path-metric spread %0d above the bound %0d", spread(metric_q), SPREAD_MAX);

  // verilator lint_on SYNCASYNCNET

endmodule
