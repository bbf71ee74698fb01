// Checker binds for the common wrappers
bind kr_async_fifo kr_async_fifo_checker #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_checker (
    .wr_clk      (wr_clk),
    .wr_rst_n    (wr_rst_n),
    .wr_en       (wr_en),
    .wr_full     (wr_full),
    .wr_live     (wr_live),
    .wr_flush    (wr_flush),
    .wr_gray_q   (wr_gray_q),
    .wr_bin_q    (wr_bin_q),
    .wr_rd_gray_s(wr_rd_gray_s),
    .rd_clk      (rd_clk),
    .rd_rst_n    (rd_rst_n),
    .rd_en       (rd_en),
    .rd_empty    (rd_empty),
    .rd_live     (rd_live),
    .rd_flush    (rd_flush),
    .rd_gray_q   (rd_gray_q),
    .rd_bin_q    (rd_bin_q),
    .rd_wr_gray_s(rd_wr_gray_s)
);

bind kr_handshake_sync kr_handshake_sync_checker #(
    .WIDTH(WIDTH)
) u_checker (
    .src_clk   (src_clk),
    .src_rst_n (src_rst_n),
    .src_valid (src_valid),
    .src_ready (src_ready),
    .src_data  (src_data),
    .src_req_q (src_req_q),
    .src_ack_s (src_ack_s),
    .src_data_q(src_data_q),
    .dst_clk   (dst_clk),
    .dst_rst_n (dst_rst_n),
    .dst_valid (dst_valid),
    .dst_ready (dst_ready),
    .dst_data  (dst_data),
    .dst_ack_q (dst_ack_q)
);
