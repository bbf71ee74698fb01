// Checker binding for timing recovery
bind kr_tr kr_tr_checker #(
    .KICK_WAIT (KICK_WAIT),
    .FREQ_LIMIT(FREQ_LIMIT),
    .FE_LATENCY(FE_LATENCY)
) u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .pi_code          (pi_code),
    .loop_freeze      (loop_freeze),
    .fit_hot          (fit_hot),
    .fit_update       (fit_update),
    .tr_seq_freq_valid(tr_seq_freq_valid),
    .tr_seq_freq      (tr_seq_freq),
    .integrator       (integrator),
    .pull_in          (pull_in),
    .kick             (kick),
    .error_used       (error_used),
    .seq_rx_start     (seq_rx_start),
    .seq_rx_replay    (seq_rx_cmd.replay),
    .seq_rx_target    (seq_rx_profile.target),
    .fe_eq_valid      (fe_eq_valid),
    .fe_eq_first      (fe_eq_first),
    .viterbi_valid    (viterbi_valid),
    .mm_taps          (u_mm.tap_q),
    .mm_table         (u_mm.table_q),
    .adapt_target     (adapt_target_q),
    .tr_adapt_valid   (tr_adapt_valid)
);
