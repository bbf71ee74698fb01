// Checker attachment for the LDPC decoder
bind kr_ldpc kr_ldpc_checker #(
    .LLR_W  (LLR_W),
    .DEC_CPC(DEC_CPC)
) u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .sched_ldpc_start     (sched_ldpc_start),
    .sched_ldpc_abort     (sched_ldpc_abort),
    .ldpc_sched_busy      (ldpc_sched_busy),
    .ldpc_sched_done      (ldpc_sched_done),
    .ldpc_sched_iters     (ldpc_sched_iters),
    .ldpc_ilv_load_req    (ldpc_ilv_load_req),
    .ilv_ldpc_load_valid  (ilv_ldpc_load_valid),
    .ilv_ldpc_load_circ   (ilv_ldpc_load_circ),
    .ldpc_ilv_export_valid(ldpc_ilv_export_valid),
    .ldpc_ilv_export_circ (ldpc_ilv_export_circ),
    .ldpc_ilv_export_llr  (ldpc_ilv_export_llr),
    .ilv_ldpc_export_ready(ilv_ldpc_export_ready),
    .ldpc_sched_hd_valid  (ldpc_sched_hd_valid),
    .ldpc_sched_hd_circ   (ldpc_sched_hd_circ),
    .ldpc_sched_hd        (ldpc_sched_hd),
    .sched_ldpc_hd_ready  (sched_ldpc_hd_ready),
    .issue_update         (u_ctrl.fetch_valid_q && !u_ctrl.fetch_q.out),
    .stop_writes          (u_ctrl.stop_writes_q),
    .post_read_en         (post_read_en),
    .post_read_addr       (post_read_addr),
    .post_write_en        (post_write_en),
    .post_write_addr      (post_write_addr)
);
