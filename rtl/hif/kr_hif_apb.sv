// APB4 slave with the host-domain registers, the interrupt and the host side of
// the channel register bridge. Host registers answer after one wait state.
// Channel accesses cross as one request word and one response word and hold
// PREADY low meanwhile. They wait while the host side settles after its own
// reset, and fail at once while the channel is down or when it goes down.
module kr_hif_apb
  import kr_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      apb_psel,
    input  logic                      apb_penable,
    input  logic                      apb_pwrite,
    input  logic     [APB_ADDR_W-1:0] apb_paddr,
    input  logic     [APB_DATA_W-1:0] apb_pwdata,
    input  logic     [APB_STRB_W-1:0] apb_pstrb,
    output logic     [APB_DATA_W-1:0] apb_prdata,
    output logic                      apb_pready,
    output logic                      apb_pslverr,
    output logic                      irq,
    input  logic                      host_settled,
    input  logic                      host_open_q,
    input  logic                      host_ch_reset,
    input  logic                      host_ch_down_q,
    input  logic                      host_ch_down_event,
    input  logic                      host_seen_down,
    input  logic                      cmd_dropping_q,
    input  logic                      cmd_packet_event,
    input  logic                      cmd_drop_event,
    input  logic                      cpl_first_event,
    input  logic                      cpl_cut_event,
    input  logic                      ch_error_event,
    output logic                      req_src_valid,
    input  logic                      req_src_ready,
    output reg_req_t                  req_src_data,
    input  logic                      rsp_dst_valid,
    output logic                      rsp_dst_ready,
    input  reg_rsp_t                  rsp_dst_data
);

  localparam int unsigned REG_INDEX_W = 6;
  localparam int unsigned HOST_REGS = 8;

  typedef enum logic [2:0] {
    IDX_ID          = 3'd0,
    IDX_HOST_STATUS = 3'd1,
    IDX_IRQ_STATUS  = 3'd2,
    IDX_IRQ_ENABLE  = 3'd3,
    IDX_CNT_CMD     = 3'd4,
    IDX_CNT_CPL     = 3'd5,
    IDX_CNT_IN_DROP = 3'd6,
    IDX_CNT_OUT_CUT = 3'd7
  } host_reg_e;

  // Access decode
  logic                        apb_access;
  logic                        apb_misaligned;
  logic                        apb_host_region;
  logic      [REG_INDEX_W-1:0] apb_index;
  logic                        apb_host_mapped;
  host_reg_e                   apb_host_reg;
  logic                        apb_host_access;
  logic                        apb_ch_access;

  assign apb_access = apb_psel && apb_penable && !apb_pready;
  assign apb_misaligned = (apb_paddr[1:0] != 2'b00);
  assign apb_host_region = (apb_paddr < HOST_REGS_END);
  assign apb_index = apb_paddr[REG_INDEX_W+1:2];
  assign apb_host_mapped = (apb_index < REG_INDEX_W'(HOST_REGS));
  assign apb_host_reg = host_reg_e'(apb_index[2:0]);
  assign apb_host_access = apb_access && (apb_host_region || apb_misaligned);
  assign apb_ch_access = apb_access && !apb_host_region && !apb_misaligned;

  // Bridge state
  logic bridge_wait_q;
  logic ch_available;
  logic ch_fail;
  logic ch_send;
  logic ch_done;
  logic ch_abort;

  // A request waits for the ports to open, because the channel side learns
  // that the host is up only some cycles after its own reset ends, and drops
  // requests until then
  assign ch_available = host_settled && host_open_q && !host_seen_down;
  assign ch_fail = host_settled && (host_ch_reset || host_ch_down_q);
  assign ch_send = apb_ch_access && !bridge_wait_q && !ch_fail && ch_available && req_src_ready;
  assign ch_done = apb_ch_access && bridge_wait_q && rsp_dst_valid && !ch_fail;
  assign ch_abort = apb_ch_access && ch_fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bridge_wait_q <= 1'b0;
    end else if (ch_send) begin
      bridge_wait_q <= 1'b1;
    end else if (ch_done || ch_abort) begin
      bridge_wait_q <= 1'b0;
    end
  end

  assign req_src_valid = ch_send;
  assign req_src_data  = '{addr: apb_paddr, write: apb_pwrite, wdata: apb_pwdata, strb: apb_pstrb};

  // Late responses of aborted accesses are taken and dropped
  assign rsp_dst_ready = 1'b1;

  // Host register writes, byte 0 only holds writable bits
  logic host_write;
  logic host_write_byte0;

  assign host_write = apb_host_access && apb_pwrite && !apb_misaligned && apb_host_mapped;
  assign host_write_byte0 = host_write && apb_pstrb[0];

  // Interrupt status, enable and line
  logic [IRQ_BITS-1:0] irq_status_q;
  logic [IRQ_BITS-1:0] irq_enable_q;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_clear;

  always_comb begin
    irq_set               = '0;
    irq_set[IRQ_CPL]      = cpl_first_event;
    irq_set[IRQ_CH_ERROR] = ch_error_event && host_settled;
    irq_set[IRQ_CH_DOWN]  = host_ch_down_event;
    irq_set[IRQ_OUT_CUT]  = cpl_cut_event;
    irq_set[IRQ_IN_DROP]  = cmd_drop_event;
  end

  assign irq_clear = (host_write_byte0 && apb_host_reg == IDX_IRQ_STATUS) ?
      apb_pwdata[IRQ_BITS-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq          <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (host_write_byte0 && apb_host_reg == IDX_IRQ_ENABLE) begin
        irq_enable_q <= apb_pwdata[IRQ_BITS-1:0];
      end
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // Counters
  logic [APB_DATA_W-1:0] cnt_cmd_q;
  logic [APB_DATA_W-1:0] cnt_cpl_q;
  logic [APB_DATA_W-1:0] cnt_in_drop_q;
  logic [APB_DATA_W-1:0] cnt_out_cut_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_cmd_q     <= '0;
      cnt_cpl_q     <= '0;
      cnt_in_drop_q <= '0;
      cnt_out_cut_q <= '0;
    end else begin
      if (cmd_packet_event) begin
        cnt_cmd_q <= cnt_cmd_q + 1'b1;
      end
      if (cpl_first_event) begin
        cnt_cpl_q <= cnt_cpl_q + 1'b1;
      end
      if (cmd_drop_event) begin
        cnt_in_drop_q <= cnt_in_drop_q + 1'b1;
      end
      if (cpl_cut_event) begin
        cnt_out_cut_q <= cnt_out_cut_q + 1'b1;
      end
    end
  end

  // Read data
  logic [APB_DATA_W-1:0] host_rdata;

  always_comb begin
    unique case (apb_host_reg)
      IDX_ID:          host_rdata = BLOCK_ID;
      IDX_HOST_STATUS: host_rdata = APB_DATA_W'({cmd_dropping_q, host_ch_down_q});
      IDX_IRQ_STATUS:  host_rdata = APB_DATA_W'(irq_status_q);
      IDX_IRQ_ENABLE:  host_rdata = APB_DATA_W'(irq_enable_q);
      IDX_CNT_CMD:     host_rdata = cnt_cmd_q;
      IDX_CNT_CPL:     host_rdata = cnt_cpl_q;
      IDX_CNT_IN_DROP: host_rdata = cnt_in_drop_q;
      IDX_CNT_OUT_CUT: host_rdata = cnt_out_cut_q;
      default:         host_rdata = '0;
    endcase
  end

  // Completion
  logic                  host_error;
  logic                  apb_complete;
  logic                  apb_error_next;
  logic [APB_DATA_W-1:0] apb_rdata_next;

  assign host_error   = apb_misaligned || !apb_host_mapped;
  assign apb_complete = apb_host_access || ch_done || ch_abort;

  always_comb begin
    apb_error_next = 1'b0;
    apb_rdata_next = '0;
    if (apb_host_access) begin
      apb_error_next = host_error;
      apb_rdata_next = (host_error || apb_pwrite) ? '0 : host_rdata;
    end else if (ch_done) begin
      apb_error_next = rsp_dst_data.slverr;
      apb_rdata_next = apb_pwrite ? '0 : rsp_dst_data.rdata;
    end else if (ch_abort) begin
      apb_error_next = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pready  <= 1'b0;
      apb_pslverr <= 1'b0;
      apb_prdata  <= '0;
    end else begin
      apb_pready  <= apb_complete;
      apb_pslverr <= apb_complete && apb_error_next;
      if (apb_complete) begin
        apb_prdata <= apb_rdata_next;
      end
    end
  end

endmodule
