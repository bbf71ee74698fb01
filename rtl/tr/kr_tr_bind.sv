// Checker binding for timing recovery
bind kr_tr kr_tr_checker u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .pi_code    (pi_code),
    .loop_freeze(loop_freeze)
);
