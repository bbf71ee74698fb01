// Timing recovery: placeholder boundary, the unit body is not built yet
module kr_tr
  import kr_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // Boundary inputs stay unused until the unit body is built
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic     [LANES-1:0][ADC_W-1:0] adc_sample,
    input  logic                            read_gate,
    input  logic                            seq_rx_start,
    input  rx_cmd_t                         seq_rx_cmd,
    input  profile_t                        seq_rx_profile,
    input  logic                            fe_eq_valid,
    input  logic     [LANES-1:0][ EQ_W-1:0] fe_eq_sample,
    input  logic                            fe_ta_flag,
    output logic     [ PI_W-1:0]            pi_code,
    output logic                            tr_adapt_valid,
    output logic     [LANES-1:0]            tr_adapt_decision,
    output logic     [LANES-1:0][ EQ_W-1:0] tr_adapt_error
    // verilator lint_on UNUSEDSIGNAL
);

  // Outputs idle until the unit is built
  assign pi_code           = '0;
  assign tr_adapt_valid    = 1'b0;
  assign tr_adapt_decision = '0;
  assign tr_adapt_error    = '0;

endmodule
