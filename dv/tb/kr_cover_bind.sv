// Cover points bound into the block
bind kr_rdc kr_cover u_cover (
    .clk_ch            (clk_ch),
    .rst_ch_n          (rst_ch_n),
    .clk_host          (clk_host),
    .rst_host_n        (rst_host_n),
    .read_gate         (read_gate),
    .write_gate        (write_gate),
    .apb_psel          (apb_psel),
    .cmd_axis_tvalid   (cmd_axis_tvalid),
    .cmd_axis_tready   (cmd_axis_tready),
    .cmd_axis_tlast    (cmd_axis_tlast),
    .cpl_axis_tdata    (cpl_axis_tdata),
    .cpl_axis_tvalid   (cpl_axis_tvalid),
    .cpl_axis_tready   (cpl_axis_tready),
    .cpl_axis_tlast    (cpl_axis_tlast),
    .wrf_seq_busy      (wrf_seq_busy),
    .rx_seq_busy       (rx_seq_busy),
    .rx_seq_replay_busy(rx_seq_replay_busy),
    .ldpc_busy         (|ldpc_sched_busy),
    .error_set         (u_seq.u_gate.error_set),
    .read_rise         (u_seq.u_gate.read_rise),
    .write_rise        (u_seq.u_gate.write_rise),
    .zone_freq_write   (u_seq.u_regs.zone_freq_write),
    .zone_freq_zone    (u_seq.u_regs.zone_freq_zone),
    .writeback_armed   (u_seq.u_regs.writeback_armed_q),
    .writeback_zone    (u_seq.u_regs.writeback_zone_q),
    .tr_seq_freq_valid (tr_seq_freq_valid),
    .seq_rx_start      (u_seq.u_regs.seq_rx_start),
    .seq_rx_replay     (u_seq.u_regs.seq_rx_replay),
    .seq_rx_zone       (u_seq.u_regs.seq_rx_zone)
);

// The state codes come from the job records' own type
bind kr_sched_jobs kr_cover_sched #(
    .JOBS    (JOBS),
    .DECODERS(DECODERS)
) u_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .state        (state_q),
    .expire       (expire),
    .dec_live     (dec_live),
    .job_rx       (JOB_RX),
    .job_wait_dec (JOB_WAIT_DEC),
    .job_dec      (JOB_DEC),
    .job_wait_det (JOB_WAIT_DET),
    .job_det      (JOB_DET),
    .job_last_load(JOB_LAST_LOAD),
    .job_last     (JOB_LAST),
    .job_hard     (JOB_HARD),
    .job_check    (JOB_CHECK),
    .job_cpl      (JOB_CPL)
);

// Simulation side of the interleave proof
bind kr_ilv_media_map kr_ilv_map_sva u_map_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .restart    (restart),
    .data_start (data_start),
    .advance    (advance),
    .group      (group_q),
    .local_index(local_q),
    .data_mask  (data_mask)
);
