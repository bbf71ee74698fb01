// Checker binding for the adaptation and statistics unit
bind kr_adapt kr_adapt_checker u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .seq_adapt_reg_valid  (seq_adapt_reg_valid),
    .adapt_seq_reg_ready  (adapt_seq_reg_ready),
    .adapt_seq_rsp_valid  (adapt_seq_rsp_valid),
    .read_gate            (read_gate),
    .seq_rx_start         (seq_rx_start),
    .seq_rx_replay        (seq_rx_cmd.replay),
    .rx_seq_replay_busy   (rx_seq_replay_busy),
    .adapt_fe_replay_valid(adapt_fe_replay_valid),
    .adapt_fe_tap_valid   (adapt_fe_tap_valid),
    .capture_start        (u_capture.capture_start),
    .ram_write            (u_capture.ram_en_q && u_capture.ram_we_q),
    .ram_enable           (u_capture.ram_en_q),
    .ram_addr             (u_capture.ram_addr_q),
    .capture_length       (capture_length),
    .hist_clear           (hist_clear),
    .hist_count           (hist_count)
);
