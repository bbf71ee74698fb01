// Checker bind for kr_hif
bind kr_hif kr_hif_checker u_checker (
    .clk_host          (clk_host),
    .clk_ch            (clk_ch),
    .host_rst_n        (host_rst_n),
    .ch_core_rst_n     (ch_core_rst_n),
    .apb_psel          (apb_psel),
    .apb_penable       (apb_penable),
    .apb_pready        (apb_pready),
    .apb_pslverr       (apb_pslverr),
    .cmd_axis_tdata    (cmd_axis_tdata),
    .cmd_axis_tvalid   (cmd_axis_tvalid),
    .cmd_axis_tready   (cmd_axis_tready),
    .cmd_axis_tlast    (cmd_axis_tlast),
    .cpl_axis_tdata    (cpl_axis_tdata),
    .cpl_axis_tvalid   (cpl_axis_tvalid),
    .cpl_axis_tready   (cpl_axis_tready),
    .cpl_axis_tlast    (cpl_axis_tlast),
    .cpl_axis_tuser    (cpl_axis_tuser),
    .irq               (irq),
    .irq_status_q      (u_apb.irq_status_q),
    .irq_enable_q      (u_apb.irq_enable_q),
    .host_ch_down_q    (host_ch_down_q),
    .hif_seq_cmd_valid (hif_seq_cmd_valid),
    .hif_seq_cmd_ready (hif_seq_cmd_ready),
    .hif_seq_cmd_data  (hif_seq_cmd_data),
    .hif_seq_cmd_last  (hif_seq_cmd_last),
    .seq_hif_cpl_ready (seq_hif_cpl_ready),
    .hif_seq_reg_valid (hif_seq_reg_valid),
    .seq_hif_reg_ready (seq_hif_reg_ready),
    .hif_seq_reg_req   (hif_seq_reg_req),
    .seq_hif_rsp_valid (seq_hif_rsp_valid),
    .hif_seq_host_reset(hif_seq_host_reset)
);

bind kr_hif_reset kr_hif_reset_checker u_reset_checker (
    .clk_host        (clk_host),
    .rst_host_n      (rst_host_n),
    .clk_ch          (clk_ch),
    .rst_ch_n        (rst_ch_n),
    .ch_port_rst_n   (ch_port_rst_n),
    .ch_core_rst_in_n(ch_core_rst_in_n),
    .ch_core_rst_n   (ch_core_rst_n)
);
