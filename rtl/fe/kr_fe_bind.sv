// Checker binding for the front end
bind kr_fe kr_fe_checker #(
    .FIR_TAPS(FIR_TAPS)
) u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .read_gate            (read_gate),
    .seq_rx_start         (seq_rx_start),
    .seq_rx_replay        (seq_rx_replay),
    .adapt_fe_replay_valid(adapt_fe_replay_valid),
    .adapt_fe_tap_valid   (adapt_fe_tap_valid),
    .fe_eq_valid          (fe_eq_valid),
    .fe_eq_first          (fe_eq_first),
    .fe_eq_erasure        (fe_eq_erasure),
    .fe_ta_flag           (fe_ta_flag),
    .loop_update_s3       (loop_update_s3),
    .base_dc              (u_baseline.dc_q),
    .agc_gain             (u_agc.gain_q),
    .agc_tracking         (u_agc.tracking_q),
    .agc_track_s5         (u_agc.track_s5_q),
    .fir_tap              (u_fir.tap_q)
);
