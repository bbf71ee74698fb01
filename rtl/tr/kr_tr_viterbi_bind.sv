// Checker binding for the windowed Viterbi
bind kr_tr_viterbi kr_tr_viterbi_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .target_load (target_load),
    .target      (target),
    .in_valid    (in_valid),
    .in_first    (in_first),
    .out_valid   (out_valid),
    .valid_q     (valid_q),
    .best        (best),
    .window_ideal({window_ideal_q, window_ideal})
);

bind kr_tr_viterbi_stage kr_tr_viterbi_stage_checker u_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .metric(metric),
    .pair  (pair)
);
