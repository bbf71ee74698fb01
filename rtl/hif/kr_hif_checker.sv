// Assertions for kr_hif
module kr_hif_checker
  import kr_pkg::*;
(
    input logic                    clk_host,
    input logic                    clk_ch,
    input logic                    host_rst_n,
    input logic                    ch_core_rst_n,
    input logic                    apb_psel,
    input logic                    apb_penable,
    input logic                    apb_pready,
    input logic                    apb_pslverr,
    input logic     [  AXIS_W-1:0] cmd_axis_tdata,
    input logic                    cmd_axis_tvalid,
    input logic                    cmd_axis_tready,
    input logic                    cmd_axis_tlast,
    input logic     [  AXIS_W-1:0] cpl_axis_tdata,
    input logic                    cpl_axis_tvalid,
    input logic                    cpl_axis_tready,
    input logic                    cpl_axis_tlast,
    input logic                    cpl_axis_tuser,
    input logic                    irq,
    input logic     [IRQ_BITS-1:0] irq_status_q,
    input logic     [IRQ_BITS-1:0] irq_enable_q,
    input logic     [IRQ_BITS-1:0] irq_set,
    input logic                    host_settled,
    input logic                    seq_hif_error_event,
    input logic                    host_ch_down_q,
    input logic                    hif_seq_cmd_valid,
    input logic                    hif_seq_cmd_ready,
    input logic     [  AXIS_W-1:0] hif_seq_cmd_data,
    input logic                    hif_seq_cmd_last,
    input logic                    seq_hif_cpl_ready,
    input logic                    hif_seq_reg_valid,
    input logic                    seq_hif_reg_ready,
    input reg_req_t                hif_seq_reg_req,
    input logic                    seq_hif_rsp_valid,
    input logic                    hif_seq_host_reset
);

  // Assertions sample the resets that the design uses asynchronously
  // verilator lint_off SYNCASYNCNET

  // Command stream, rules for the sender
  a_cmd_held :
  assert property (@(posedge clk_host) disable iff (!host_rst_n)
    cmd_axis_tvalid && !cmd_axis_tready |=>
      cmd_axis_tvalid && $stable(
      cmd_axis_tdata
  ) && $stable(
      cmd_axis_tlast
  ))
  else $error("command beat changed before it was taken");

  // Completion stream
  a_cpl_held :
  assert property (@(posedge clk_host) disable iff (!host_rst_n)
    cpl_axis_tvalid && !cpl_axis_tready |=> cpl_axis_tvalid && $stable(
      cpl_axis_tdata
  ) && $stable(
      cpl_axis_tlast
  ) && $stable(
      cpl_axis_tuser
  ))
  else $error("completion beat changed before it was taken");

  a_cpl_closing_beat :
  assert property (@(posedge clk_host) disable iff (!host_rst_n)
    cpl_axis_tvalid && cpl_axis_tuser |-> cpl_axis_tlast && (cpl_axis_tdata == '0))
  else $error("closing beat without TLAST or with data");

  // APB
  a_pready_in_access :
  assert property (@(posedge clk_host) disable iff (!host_rst_n)
    apb_pready |-> apb_psel && apb_penable)
  else $error("PREADY outside the access phase");

  a_pslverr_with_pready :
  assert property (@(posedge clk_host) disable iff (!host_rst_n) apb_pslverr |-> apb_pready)
  else $error("PSLVERR without PREADY");

  // Ports closed while the channel is down or in reset
  a_cmd_closed_while_down :
  assert property (@(posedge clk_host) disable iff (!host_rst_n)
    host_ch_down_q || !ch_core_rst_n |-> !cmd_axis_tready)
  else $error("command stream ready while the channel is down");

  // Nothing accepted by logic in reset. Both checks start at the second edge
  // of a reset: at power-up a flop behind a synchronized reset that starts low
  // sees no reset edge in simulation and is cleared only by the first clock.
  a_host_quiet_in_reset :
  assert property (@(posedge clk_host)
    !host_rst_n ##1 !host_rst_n |-> !cmd_axis_tready && !cpl_axis_tvalid && !apb_pready && !irq)
  else $error("host port active in reset");

  a_ch_quiet_in_reset :
  assert property (@(posedge clk_ch)
    !ch_core_rst_n ##1 !ch_core_rst_n |->
      !hif_seq_cmd_valid && !seq_hif_cpl_ready && !hif_seq_reg_valid)
  else $error("channel port active in reset");

  a_ch_quiet_in_host_reset :
  assert property (@(posedge clk_ch) disable iff (!ch_core_rst_n)
    hif_seq_host_reset |-> !hif_seq_cmd_valid && !seq_hif_cpl_ready)
  else $error("channel port active during a host reset");

  // Channel side streams and register requests
  a_seq_cmd_held :
  assert property (@(posedge clk_ch) disable iff (!ch_core_rst_n || hif_seq_host_reset)
    hif_seq_cmd_valid && !hif_seq_cmd_ready |=> hif_seq_cmd_valid &&
      $stable(
      hif_seq_cmd_data
  ) && $stable(
      hif_seq_cmd_last
  ))
  else $error("channel command beat changed before it was taken");

  a_reg_req_held :
  assert property (@(posedge clk_ch) disable iff (!ch_core_rst_n)
    hif_seq_reg_valid && !seq_hif_reg_ready |=> hif_seq_reg_valid && $stable(
      hif_seq_reg_req
  ))
  else $error("register request changed before it was taken");

  logic reg_outstanding_q;

  always_ff @(posedge clk_ch or negedge ch_core_rst_n) begin
    if (!ch_core_rst_n) begin
      reg_outstanding_q <= 1'b0;
    end else if (hif_seq_reg_valid && seq_hif_reg_ready) begin
      reg_outstanding_q <= 1'b1;
    end else if (seq_hif_rsp_valid) begin
      reg_outstanding_q <= 1'b0;
    end
  end

  a_reg_one_outstanding :
  assert property (@(posedge clk_ch) disable iff (!ch_core_rst_n)
    reg_outstanding_q |-> !hif_seq_reg_valid)
  else $error("second register request before the response");

  // Interrupt line follows status and enable
  a_irq_level :
  assert property (@(posedge clk_host) disable iff (!host_rst_n) ##1 irq == $past(
      |(irq_status_q & irq_enable_q)
  ))
  else $error("interrupt line out of step with its registers");

  // Channel errors reach IRQ_STATUS. The checker counts the channel's error
  // events in clk_ch and reads the count raw in clk_host, which only a checker
  // may do. The count is kept through channel resets, so that a host side
  // that misses a whole reset, with clk_host stopped, still sees the events
  // after it. An event must set CH_ERROR within ERROR_BOUND host cycles,
  // unless the host side is in reset or the channel core enters reset first,
  // because that reset takes back a request not yet seen. A host side that
  // has not settled after its own reset starts with no events owed. The bound
  // covers a request that waits for the one before it to be acknowledged.
  localparam int unsigned ERROR_COUNT_W = 8;
  localparam int unsigned ERROR_BOUND = 16;

  logic [ERROR_COUNT_W-1:0] ch_errors_q = '0;
  logic [ERROR_COUNT_W-1:0] host_errors_seen_q;
  logic [  ERROR_COUNT_W:0] host_error_age_q;
  logic                     host_error_raised;

  always @(posedge clk_ch) begin
    if (seq_hif_error_event) begin
      ch_errors_q <= ch_errors_q + 1'b1;
    end
  end

  assign host_error_raised = (ch_errors_q != host_errors_seen_q);

  // Host cycles since an event was last raised, saturating
  always_ff @(posedge clk_host) begin
    host_errors_seen_q <= ch_errors_q;
    if (host_error_raised) begin
      host_error_age_q <= '0;
    end else if (host_error_age_q != '1) begin
      host_error_age_q <= host_error_age_q + 1'b1;
    end
  end

  a_ch_error_reported :
  assert property (@(posedge clk_host) disable iff (!host_rst_n || !ch_core_rst_n)
    host_settled && host_error_raised |-> ##[0:ERROR_BOUND] irq_set[IRQ_CH_ERROR])
  else $error("channel error event without CH_ERROR");

  a_ch_error_cause :
  assert property (@(posedge clk_host) disable iff (!host_rst_n)
    irq_set[IRQ_CH_ERROR] |-> host_error_age_q <= (ERROR_COUNT_W + 1)'(ERROR_BOUND))
  else $error("CH_ERROR with no channel error event");

  // verilator lint_on SYNCASYNCNET

endmodule
