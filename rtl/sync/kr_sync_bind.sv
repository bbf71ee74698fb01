// Checker binding for the sync-mark detector and framer
bind kr_sync kr_sync_checker #(
    .LLR_W(LLR_W)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .seq_rx_start   (seq_rx_start),
    .idet_sync_valid(idet_sync_valid),
    .idet_sync_ready(idet_sync_ready),
    .idet_sync_llr  (idet_sync_llr),
    .idet_sync_hard (idet_sync_hard),
    .sync_ilv_valid (sync_ilv_valid),
    .sync_ilv_ready (sync_ilv_ready),
    .sync_ilv_llr   (sync_ilv_llr),
    .sync_ilv_index (sync_ilv_index),
    .sync_sched_done(sync_sched_done),
    .sync_sched_mark(sync_sched_mark),
    .beat_first     (beat_first),
    .plan_valid     (u_frame.plan_valid_q),
    .read_last      (u_frame.emit_last),
    .fetch_left_zero(u_frame.fetch_left_q == '0),
    .fetch_busy     (u_frame.fetch_busy_q),
    .queue_overrun  (u_frame.queue_count_q > 3'd4)
);
