// Iteration scheduler and output: placeholder boundary, the unit body is not built yet
// Parameters belong to the boundary and stay unused until the body is built
// verilator lint_off UNUSEDPARAM
module kr_sched
  import kr_pkg::*;
#(
    parameter int unsigned LLR_W   = 6,
    parameter int unsigned DEC_CPC = 2
) (
    // verilator lint_off UNUSEDSIGNAL
    // Boundary inputs stay unused until the unit body is built
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      sector_pulse,
    // sequencer
    output logic                                      sched_seq_admit,
    output logic     [     SLOT_W-1:0]                sched_seq_slot,
    input  logic                                      seq_rx_start,
    input  rx_cmd_t                                   seq_rx_cmd,
    input  profile_t                                  seq_rx_profile,
    output logic                                      rx_seq_busy,
    output logic                                      sched_seq_cpl_valid,
    input  logic                                      seq_sched_cpl_ready,
    output rd_cpl_t                                   sched_seq_cpl,
    input  logic                                      seq_sched_data_req,
    input  logic     [     RBUF_W-1:0]                seq_sched_data_rbuf,
    output logic                                      sched_seq_data_valid,
    input  logic                                      seq_sched_data_ready,
    output logic     [     AXIS_W-1:0]                sched_seq_data,
    output logic                                      sched_seq_data_last,
    input  logic     [    EPOCH_W-1:0]                seq_sched_epoch,
    // receive path
    input  logic                                      sync_sched_done,
    input  mark_e                                     sync_sched_mark,
    input  logic     [           15:0]                sync_sched_data_start,
    input  logic                                      ilv_sched_rx_done,
    input  logic                                      ilv_sched_gdet_done,
    output logic                                      sched_ilv_rx_start,
    output logic     [     SLOT_W-1:0]                sched_ilv_rx_slot,
    output logic                                      sched_ilv_gdet_start,
    output logic     [     SLOT_W-1:0]                sched_ilv_gdet_slot,
    output logic                                      sched_ilv_gdet_abort,
    output logic     [     SLOT_W-1:0]                sched_ilv_ldpc_slot,
    output logic     [TARGET_TAPS-1:0][ TARGET_W-1:0] sched_gdet_target,
    output logic     [            7:0]                sched_gdet_llr_scale,
    // decoder
    output logic                                      sched_ldpc_start,
    output logic     [            2:0]                sched_ldpc_local_iters,
    output logic                                      sched_ldpc_abort,
    input  logic                                      ldpc_sched_busy,
    input  logic                                      ldpc_sched_done,
    input  logic                                      ldpc_sched_converged,
    input  logic     [            2:0]                ldpc_sched_iters,
    input  logic                                      ldpc_sched_hd_valid,
    input  logic     [            7:0]                ldpc_sched_hd_circ,
    input  logic     [    DEC_CPC-1:0][CIRC_BITS-1:0] ldpc_sched_hd,
    output logic                                      sched_ldpc_hd_ready
    // verilator lint_on UNUSEDSIGNAL
);

  // Outputs idle until the unit is built; no read is admitted
  assign sched_seq_admit        = 1'b0;
  assign sched_seq_slot         = '0;
  assign rx_seq_busy            = 1'b0;
  assign sched_seq_cpl_valid    = 1'b0;
  assign sched_seq_cpl          = '0;
  assign sched_seq_data_valid   = 1'b0;
  assign sched_seq_data         = '0;
  assign sched_seq_data_last    = 1'b0;
  assign sched_ilv_rx_start     = 1'b0;
  assign sched_ilv_rx_slot      = '0;
  assign sched_ilv_gdet_start   = 1'b0;
  assign sched_ilv_gdet_slot    = '0;
  assign sched_ilv_ldpc_slot    = '0;
  assign sched_ilv_gdet_abort   = 1'b0;
  assign sched_gdet_target      = '0;
  assign sched_gdet_llr_scale   = '0;
  assign sched_ldpc_start       = 1'b0;
  assign sched_ldpc_local_iters = '0;
  assign sched_ldpc_abort       = 1'b0;
  assign sched_ldpc_hd_ready    = 1'b0;

endmodule
