// Host interface: APB4 registers and the register bridge, the command and
// completion streams through asynchronous FIFOs, the interrupt, and the reset
// qualification between the host and channel domains. Every crossing goes
// through a common wrapper.
module kr_hif
  import kr_pkg::*;
(
    input  logic                      clk_host,
    input  logic                      rst_host_n,
    input  logic                      clk_ch,
    // verilator lint_off SYNCASYNCNET
    // The raw channel reset is also sampled as data in the host clock
    input  logic                      rst_ch_n,
    // verilator lint_on SYNCASYNCNET
    output logic                      ch_core_rst_n,
    output logic                      ch_port_rst_n,
    input  logic                      apb_psel,
    input  logic                      apb_penable,
    input  logic                      apb_pwrite,
    input  logic     [APB_ADDR_W-1:0] apb_paddr,
    input  logic     [APB_DATA_W-1:0] apb_pwdata,
    input  logic     [APB_STRB_W-1:0] apb_pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // Protection attributes carry no meaning for this block
    input  logic     [           2:0] apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic     [APB_DATA_W-1:0] apb_prdata,
    output logic                      apb_pready,
    output logic                      apb_pslverr,
    input  logic     [    AXIS_W-1:0] cmd_axis_tdata,
    input  logic                      cmd_axis_tvalid,
    output logic                      cmd_axis_tready,
    input  logic                      cmd_axis_tlast,
    output logic     [    AXIS_W-1:0] cpl_axis_tdata,
    output logic                      cpl_axis_tvalid,
    input  logic                      cpl_axis_tready,
    output logic                      cpl_axis_tlast,
    output logic                      cpl_axis_tuser,
    output logic                      irq,
    output logic                      hif_seq_cmd_valid,
    input  logic                      hif_seq_cmd_ready,
    output logic     [    AXIS_W-1:0] hif_seq_cmd_data,
    output logic                      hif_seq_cmd_last,
    input  logic                      seq_hif_cpl_valid,
    output logic                      seq_hif_cpl_ready,
    input  logic     [    AXIS_W-1:0] seq_hif_cpl_data,
    input  logic                      seq_hif_cpl_last,
    output logic                      hif_seq_reg_valid,
    input  logic                      seq_hif_reg_ready,
    output reg_req_t                  hif_seq_reg_req,
    input  logic                      seq_hif_rsp_valid,
    input  reg_rsp_t                  seq_hif_rsp,
    output logic                      hif_seq_host_reset,
    input  logic                      seq_hif_error_event
);

  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned BEAT_W = AXIS_W + 1;
  localparam int unsigned REQ_W = $bits(reg_req_t);
  localparam int unsigned RSP_W = $bits(reg_rsp_t);

  // Resets and port state
  logic host_rst_n;
  logic host_settled;
  logic host_ch_reset;
  logic host_open_q;
  logic host_ch_down_q;
  logic host_ch_down_event;

  logic cmd_fifo_wr_en;
  logic [BEAT_W-1:0] cmd_fifo_wr_data;
  logic cmd_fifo_full;
  logic cmd_fifo_almost_full;
  logic cmd_fifo_wr_empty;
  logic cmd_fifo_wr_live;
  logic cmd_fifo_rd_en;
  logic [BEAT_W-1:0] cmd_fifo_rd_data;
  logic cmd_fifo_rd_empty;
  logic cmd_fifo_rd_live;
  logic cmd_fifo_host_up;

  logic cpl_fifo_wr_en;
  logic cpl_fifo_full;
  logic cpl_fifo_host_up;
  logic cpl_fifo_rd_en;
  logic [BEAT_W-1:0] cpl_fifo_rd_data;
  logic cpl_fifo_rd_empty;
  logic cpl_fifo_rd_live;

  // verilator lint_off UNUSEDSIGNAL
  // FIFO status that this block has no use for
  logic cmd_fifo_wr_peer_up;
  logic cpl_fifo_almost_full;
  logic cpl_fifo_wr_empty;
  logic cpl_fifo_wr_live;
  logic cpl_fifo_rd_peer_up;
  // verilator lint_on UNUSEDSIGNAL

  kr_hif_reset u_reset (
      .clk_host          (clk_host),
      .rst_host_n        (rst_host_n),
      .clk_ch            (clk_ch),
      .rst_ch_n          (rst_ch_n),
      .cmd_fifo_live     (cmd_fifo_wr_live),
      .cmd_fifo_empty    (cmd_fifo_wr_empty),
      .cpl_fifo_live     (cpl_fifo_rd_live),
      .cpl_fifo_empty    (cpl_fifo_rd_empty),
      .cmd_port_ready    (cmd_axis_tready),
      .host_rst_n        (host_rst_n),
      .ch_core_rst_n     (ch_core_rst_n),
      .ch_port_rst_n     (ch_port_rst_n),
      .host_settled      (host_settled),
      .host_ch_reset     (host_ch_reset),
      .host_open_q       (host_open_q),
      .host_ch_down_q    (host_ch_down_q),
      .host_ch_down_event(host_ch_down_event)
  );

  // Host reset as the channel sees it, through the FIFO handshakes. It is
  // reported only once the host side has been seen up since the last channel
  // reset, so a joint power-up does not look like a host reset to the
  // sequencer.
  logic ch_host_down;
  logic ch_host_seen_up_q;

  assign ch_host_down = !cmd_fifo_host_up || !cpl_fifo_host_up;

  always_ff @(posedge clk_ch or negedge ch_core_rst_n) begin
    if (!ch_core_rst_n) begin
      ch_host_seen_up_q <= 1'b0;
    end else if (cmd_fifo_rd_live) begin
      ch_host_seen_up_q <= 1'b1;
    end
  end

  assign hif_seq_host_reset = ch_host_seen_up_q && ch_host_down;

  // Command stream
  logic cmd_dropping_q;
  logic cmd_packet_event;
  logic cmd_drop_event;

  kr_hif_cmd u_cmd (
      .clk                 (clk_host),
      .rst_n               (host_rst_n),
      .host_open_q         (host_open_q),
      .host_ch_reset       (host_ch_reset),
      .cmd_axis_tdata      (cmd_axis_tdata),
      .cmd_axis_tvalid     (cmd_axis_tvalid),
      .cmd_axis_tready     (cmd_axis_tready),
      .cmd_axis_tlast      (cmd_axis_tlast),
      .cmd_fifo_wr_en      (cmd_fifo_wr_en),
      .cmd_fifo_wr_data    (cmd_fifo_wr_data),
      .cmd_fifo_full       (cmd_fifo_full),
      .cmd_fifo_almost_full(cmd_fifo_almost_full),
      .cmd_dropping_q      (cmd_dropping_q),
      .cmd_packet_event    (cmd_packet_event),
      .cmd_drop_event      (cmd_drop_event)
  );

  kr_async_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(FIFO_DEPTH)
  ) u_cmd_fifo (
      .wr_clk        (clk_host),
      .wr_rst_n      (host_rst_n),
      .wr_en         (cmd_fifo_wr_en),
      .wr_data       (cmd_fifo_wr_data),
      .wr_full       (cmd_fifo_full),
      .wr_almost_full(cmd_fifo_almost_full),
      .wr_empty      (cmd_fifo_wr_empty),
      .wr_live       (cmd_fifo_wr_live),
      .wr_peer_up    (cmd_fifo_wr_peer_up),
      .rd_clk        (clk_ch),
      .rd_rst_n      (ch_core_rst_n),
      .rd_en         (cmd_fifo_rd_en),
      .rd_data       (cmd_fifo_rd_data),
      .rd_empty      (cmd_fifo_rd_empty),
      .rd_live       (cmd_fifo_rd_live),
      .rd_peer_up    (cmd_fifo_host_up)
  );

  assign hif_seq_cmd_valid = !cmd_fifo_rd_empty && !ch_host_down;
  assign hif_seq_cmd_data = cmd_fifo_rd_data[AXIS_W-1:0];
  assign hif_seq_cmd_last = cmd_fifo_rd_data[AXIS_W];
  assign cmd_fifo_rd_en = hif_seq_cmd_valid && hif_seq_cmd_ready;

  // Completion stream
  logic cpl_first_event;
  logic cpl_cut_event;

  assign seq_hif_cpl_ready = !cpl_fifo_full && !ch_host_down;
  assign cpl_fifo_wr_en = seq_hif_cpl_valid && seq_hif_cpl_ready;

  kr_async_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(FIFO_DEPTH)
  ) u_cpl_fifo (
      .wr_clk        (clk_ch),
      .wr_rst_n      (ch_core_rst_n),
      .wr_en         (cpl_fifo_wr_en),
      .wr_data       ({seq_hif_cpl_last, seq_hif_cpl_data}),
      .wr_full       (cpl_fifo_full),
      .wr_almost_full(cpl_fifo_almost_full),
      .wr_empty      (cpl_fifo_wr_empty),
      .wr_live       (cpl_fifo_wr_live),
      .wr_peer_up    (cpl_fifo_host_up),
      .rd_clk        (clk_host),
      .rd_rst_n      (host_rst_n),
      .rd_en         (cpl_fifo_rd_en),
      .rd_data       (cpl_fifo_rd_data),
      .rd_empty      (cpl_fifo_rd_empty),
      .rd_live       (cpl_fifo_rd_live),
      .rd_peer_up    (cpl_fifo_rd_peer_up)
  );

  kr_hif_cpl u_cpl (
      .clk             (clk_host),
      .rst_n           (host_rst_n),
      .host_open_q     (host_open_q),
      .host_ch_reset   (host_ch_reset),
      .cpl_fifo_empty  (cpl_fifo_rd_empty),
      .cpl_fifo_rd_data(cpl_fifo_rd_data),
      .cpl_fifo_rd_en  (cpl_fifo_rd_en),
      .cpl_axis_tdata  (cpl_axis_tdata),
      .cpl_axis_tvalid (cpl_axis_tvalid),
      .cpl_axis_tready (cpl_axis_tready),
      .cpl_axis_tlast  (cpl_axis_tlast),
      .cpl_axis_tuser  (cpl_axis_tuser),
      .cpl_first_event (cpl_first_event),
      .cpl_cut_event   (cpl_cut_event)
  );

  // Register bridge
  logic                 req_src_valid;
  logic                 req_src_ready;
  reg_req_t             req_src_data;
  logic                 req_dst_valid;
  logic                 req_dst_ready;
  logic     [REQ_W-1:0] req_dst_bits;
  logic                 rsp_src_valid;
  logic                 rsp_src_ready;
  reg_rsp_t             rsp_src_data;
  logic                 rsp_dst_valid;
  logic                 rsp_dst_ready;
  logic     [RSP_W-1:0] rsp_dst_bits;
  logic                 host_seen_down;

  kr_handshake_sync #(
      .WIDTH(REQ_W)
  ) u_req_sync (
      .src_clk  (clk_host),
      .src_rst_n(host_rst_n),
      .src_valid(req_src_valid),
      .src_ready(req_src_ready),
      .src_data (req_src_data),
      .dst_clk  (clk_ch),
      .dst_rst_n(ch_core_rst_n),
      .dst_valid(req_dst_valid),
      .dst_ready(req_dst_ready),
      .dst_data (req_dst_bits)
  );

  kr_hif_bridge u_bridge (
      .clk              (clk_ch),
      .rst_n            (ch_core_rst_n),
      .host_down        (ch_host_down),
      .req_dst_valid    (req_dst_valid),
      .req_dst_ready    (req_dst_ready),
      .req_dst_data     (reg_req_t'(req_dst_bits)),
      .rsp_src_valid    (rsp_src_valid),
      .rsp_src_ready    (rsp_src_ready),
      .rsp_src_data     (rsp_src_data),
      .hif_seq_reg_valid(hif_seq_reg_valid),
      .seq_hif_reg_ready(seq_hif_reg_ready),
      .hif_seq_reg_req  (hif_seq_reg_req),
      .seq_hif_rsp_valid(seq_hif_rsp_valid),
      .seq_hif_rsp      (seq_hif_rsp)
  );

  kr_handshake_sync #(
      .WIDTH(RSP_W)
  ) u_rsp_sync (
      .src_clk  (clk_ch),
      .src_rst_n(ch_core_rst_n),
      .src_valid(rsp_src_valid),
      .src_ready(rsp_src_ready),
      .src_data (rsp_src_data),
      .dst_clk  (clk_host),
      .dst_rst_n(host_rst_n),
      .dst_valid(rsp_dst_valid),
      .dst_ready(rsp_dst_ready),
      .dst_data (rsp_dst_bits)
  );

  // New accesses wait until the channel has seen the host domain up again
  kr_cdc_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_host_down_sync (
      .clk  (clk_host),
      .rst_n(host_rst_n),
      .d    (ch_host_down),
      .q    (host_seen_down)
  );

  // Channel error events cross as a request and acknowledge, and events that
  // come while a request is in flight are merged into the next one. A toggle
  // would not do: two events while clk_host is stopped, or an event and the
  // core reset's clear of the toggle, bring it back to its old level unseen.
  // A core reset can only take a request back, never raise one.
  logic ch_error_pending_q;
  logic ch_error_ready;
  logic ch_error_event;

  // verilator lint_off UNUSEDSIGNAL
  // An event carries no word
  logic ch_error_word;
  // verilator lint_on UNUSEDSIGNAL

  always_ff @(posedge clk_ch or negedge ch_core_rst_n) begin
    if (!ch_core_rst_n) begin
      ch_error_pending_q <= 1'b0;
    end else begin
      ch_error_pending_q <= seq_hif_error_event || (ch_error_pending_q && !ch_error_ready);
    end
  end

  kr_handshake_sync #(
      .WIDTH(1)
  ) u_error_sync (
      .src_clk  (clk_ch),
      .src_rst_n(ch_core_rst_n),
      .src_valid(ch_error_pending_q),
      .src_ready(ch_error_ready),
      .src_data (1'b0),
      .dst_clk  (clk_host),
      .dst_rst_n(host_rst_n),
      .dst_valid(ch_error_event),
      .dst_ready(1'b1),
      .dst_data (ch_error_word)
  );

  // APB slave and host registers
  kr_hif_apb u_apb (
      .clk               (clk_host),
      .rst_n             (host_rst_n),
      .apb_psel          (apb_psel),
      .apb_penable       (apb_penable),
      .apb_pwrite        (apb_pwrite),
      .apb_paddr         (apb_paddr),
      .apb_pwdata        (apb_pwdata),
      .apb_pstrb         (apb_pstrb),
      .apb_prdata        (apb_prdata),
      .apb_pready        (apb_pready),
      .apb_pslverr       (apb_pslverr),
      .irq               (irq),
      .host_settled      (host_settled),
      .host_open_q       (host_open_q),
      .host_ch_reset     (host_ch_reset),
      .host_ch_down_q    (host_ch_down_q),
      .host_ch_down_event(host_ch_down_event),
      .host_seen_down    (host_seen_down),
      .cmd_dropping_q    (cmd_dropping_q),
      .cmd_packet_event  (cmd_packet_event),
      .cmd_drop_event    (cmd_drop_event),
      .cpl_first_event   (cpl_first_event),
      .cpl_cut_event     (cpl_cut_event),
      .ch_error_event    (ch_error_event),
      .req_src_valid     (req_src_valid),
      .req_src_ready     (req_src_ready),
      .req_src_data      (req_src_data),
      .rsp_dst_valid     (rsp_dst_valid),
      .rsp_dst_ready     (rsp_dst_ready),
      .rsp_dst_data      (reg_rsp_t'(rsp_dst_bits))
  );

endmodule
