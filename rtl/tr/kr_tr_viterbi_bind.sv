// Checker binding for the windowed Viterbi
bind kr_tr_viterbi kr_tr_viterbi_checker u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .target_load(target_load),
    .in_valid   (in_valid),
    .out_valid  (out_valid),
    .valid_q    (valid_q),
    .best       (best)
);

bind kr_tr_viterbi_stage kr_tr_viterbi_stage_checker u_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .metric(metric),
    .pair  (pair)
);
