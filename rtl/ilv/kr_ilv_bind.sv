// Checker binding for the interleave buffer
bind kr_ilv kr_ilv_checker #(
    .DEC_CPC   (DEC_CPC),
    .RX_ENTRIES(RX_ENTRIES),
    .CLIENTS   (CLIENTS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .sched_ilv_rx_start(sched_ilv_rx_start),
    .sched_ilv_rx_slot(sched_ilv_rx_slot),
    .ilv_sched_rx_done(ilv_sched_rx_done),
    .sched_ilv_gdet_start(sched_ilv_gdet_start),
    .sched_ilv_gdet_slot(sched_ilv_gdet_slot),
    .ilv_sched_gdet_ready(ilv_sched_gdet_ready),
    .gdet_owns(gdet_owns),
    .gdet_slot(gdet_pass_slot_q),
    .sched_ilv_ldpc_slot(sched_ilv_ldpc_slot),
    .ldpc_ilv_load_req(ldpc_ilv_load_req),
    .ldpc_ilv_export_valid(ldpc_ilv_export_valid),
    .sched_ilv_ldpc_export(sched_ilv_ldpc_export),
    .ilv_ldpc_load_valid(ilv_ldpc_load_valid),
    .sync_ilv_valid(sync_ilv_valid),
    .sync_ilv_ready(sync_ilv_ready),
    .sync_ilv_index(sync_ilv_index),
    .framed_beat(framed_beat_q),
    .rx_slot(rx_slot_q),
    .rx_first(llr_q),
    .rx_next(push_q),
    .fe_eq_valid(fe_eq_valid),
    .fe_eq_first(fe_eq_first),
    .write_word(write_word),
    .write_slot(write_slot),
    .writer_bank_pair(write_word[1]),
    .reader_issue(reader_issue),
    .reader_same_slot(write_slot == reader_slot),
    .writer_en(write_en),
    .map_read(framed_take),
    .map_read_slot(frame_slot),
    .map_read_addr_early(map_read_addr_early),
    .reader_bank_pair(reader_pair_q[0]),
    .sample_read(slot_sample_read_en),
    .wide_read(slot_wide_read_en),
    .sample_write(slot_sample_write_en),
    .llr_request(llr_request),
    .transpose_media_hit({
      u_gdet.u_fwd.u_transpose.media_hit,
      u_gdet.u_rev.u_transpose.media_hit,
      u_rx_fwd.u_transpose.media_hit
    }),
    .transpose_word_en({
      u_gdet.u_fwd.u_transpose.word_bank_en,
      u_gdet.u_rev.u_transpose.word_bank_en,
      u_rx_fwd.u_transpose.word_bank_en
    }),
    .transpose_word_half({
      u_gdet.u_fwd.u_transpose.word_half,
      u_gdet.u_rev.u_transpose.word_half,
      u_rx_fwd.u_transpose.word_half
    })
);
