// Binding of the slot access checker, which needs the whole block
bind kr_rdc kr_ilv_owner_checker u_ilv_owner_checker (
    .clk                 (clk_ch),
    .rst_n               (ch_core_rst_n),
    .slot_owner          (u_sched.u_jobs.slot_owner_q),
    .sample_write        (u_ilv.write_en),
    .sample_write_slot   (u_ilv.writer_slot),
    .inline_read         (u_ilv.reader_issue),
    .inline_read_slot    (u_ilv.reader_slot),
    .map_read            (u_ilv.framed_take),
    .map_read_slot       (u_ilv.frame_slot),
    .word_write          (u_ilv.rx_word_valid),
    .word_write_slot     (u_ilv.llr_slot),
    .load_read           (u_ilv.load_issue),
    .export_write        (u_ilv.export_write_q),
    .ldpc_slot           (u_ilv.sched_ilv_ldpc_slot),
    .sched_ldpc_abort    (sched_ldpc_abort),
    .pass_sample_read    (u_ilv.gdet_sample_req),
    .pass_word_read      (u_ilv.gdet_word_read_req && u_ilv.gdet_owns),
    .pass_word_write     (u_ilv.gdet_word_write_valid),
    .pass_slot           (u_ilv.gdet_slot_q),
    .sched_ilv_gdet_abort(sched_ilv_gdet_abort)
);
