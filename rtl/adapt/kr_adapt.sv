// Adaptation and statistics: placeholder boundary, the unit body is not built yet
// Parameters belong to the boundary and stay unused until the body is built
// verilator lint_off UNUSEDPARAM
module kr_adapt
  import kr_pkg::*;
#(
    parameter int unsigned FIR_TAPS = 12
) (
    // verilator lint_off UNUSEDSIGNAL
    // Boundary inputs stay unused until the unit body is built
    input  logic                                        clk,
    input  logic                                        rst_n,
    // registers from 0x800
    input  logic                                        seq_adapt_reg_valid,
    output logic                                        adapt_seq_reg_ready,
    input  reg_req_t                                    seq_adapt_reg_req,
    output logic                                        adapt_seq_rsp_valid,
    output reg_rsp_t                                    adapt_seq_rsp,
    // capture and replay
    input  logic     [       LANES-1:0][     ADC_W-1:0] adc_sample,
    input  logic                                        read_gate,
    input  logic                                        seq_rx_start,
    input  rx_cmd_t                                     seq_rx_cmd,
    output logic                                        rx_seq_replay_busy,
    output logic                                        adapt_fe_replay_valid,
    output logic     [       LANES-1:0][     ADC_W-1:0] adapt_fe_replay_sample,
    // equalizer and target adaptation
    input  logic                                        fe_eq_valid,
    input  logic     [       LANES-1:0][      EQ_W-1:0] fe_eq_sample,
    input  logic                                        tr_adapt_valid,
    input  logic     [       LANES-1:0]                 tr_adapt_decision,
    input  logic     [       LANES-1:0][      EQ_W-1:0] tr_adapt_error,
    output logic                                        adapt_fe_tap_valid,
    output logic     [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] adapt_fe_tap
    // verilator lint_on UNUSEDSIGNAL
);

  logic rsp_pending_q;

  // Every access is refused until the unit is built
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_pending_q <= 1'b0;
    end else begin
      rsp_pending_q <= seq_adapt_reg_valid && !rsp_pending_q;
    end
  end

  assign adapt_seq_reg_ready    = !rsp_pending_q;
  assign adapt_seq_rsp_valid    = rsp_pending_q;
  assign adapt_seq_rsp          = '{rdata: '0, slverr: 1'b1};
  assign rx_seq_replay_busy     = 1'b0;
  assign adapt_fe_replay_valid  = 1'b0;
  assign adapt_fe_replay_sample = '0;
  assign adapt_fe_tap_valid     = 1'b0;
  assign adapt_fe_tap           = '0;

endmodule
