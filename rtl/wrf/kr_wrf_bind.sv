// Checker binding for the write formatter
bind kr_wrf kr_wrf_checker u_kr_wrf_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .port_rst_n        (port_rst_n),
    .seq_wrf_hdr_valid (seq_wrf_hdr_valid),
    .seq_wrf_hdr_ready (seq_wrf_hdr_ready),
    .seq_wrf_hdr       (seq_wrf_hdr),
    .seq_wrf_data_valid(seq_wrf_data_valid),
    .seq_wrf_data_ready(seq_wrf_data_ready),
    .seq_wrf_data      (seq_wrf_data),
    .seq_wrf_data_last (seq_wrf_data_last),
    .seq_wrf_data_bad  (seq_wrf_data_bad),
    .wrf_seq_cw_ready  (wrf_seq_cw_ready),
    .seq_wrf_start     (seq_wrf_start),
    .seq_wrf_drop      (seq_wrf_drop),
    .wrf_seq_done      (wrf_seq_done),
    .wrf_seq_done_short(wrf_seq_done_short),
    .wrf_seq_busy      (wrf_seq_busy),
    .buf_state         (buf_state_q),
    .ram_en            (ram_en),
    .ram_we            (ram_we),
    .fill_wr_en        (fill_wr_en),
    .fill_buf          (fill_buf_q),
    .encode_start      (encode_start_q),
    .encode_busy       (encode_busy),
    .encode_we         (encode_we),
    .encode_buf        (encode_buf_q),
    .drop_pending      (drop_pending_q),
    .start_take        (start_take),
    .out_valid         (out_valid),
    .write_nrz         (write_nrz),
    .write_precomp     (write_precomp)
);

bind kr_wrf_encode kr_wrf_encode_checker #(
    .ADDR_W(ADDR_W)
) u_kr_wrf_encode_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .reading  (state_q == ENC_READ),
    .pair     (pair_q),
    .pair_low (pair_low_q),
    .pair_high(pair_high_q)
);
