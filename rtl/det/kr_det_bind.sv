// Checker binds for the detector bank
bind kr_det kr_det_checker #(
    .LLR_W      (LLR_W),
    .IO_LANES   (IO_LANES),
    .SEGMENT_W  (SEGMENT_W),
    .WORD_W     (WORD_W),
    .QUEUE_W    (QUEUE_W),
    .QUEUE_WORDS(QUEUE_WORDS),
    .BLOCK_WORDS(BLOCK_WORDS)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (start),
    .in_valid       (in_valid),
    .in_ready       (in_ready),
    .in_sample      (in_sample),
    .in_erasure     (in_erasure),
    .in_apriori     (in_apriori),
    .out_valid      (out_valid),
    .out_ready      (out_ready),
    .out_llr        (out_llr),
    .out_hard       (out_hard),
    .in_segment_q   (in_segment_q),
    .in_word_q      (in_word_q),
    .queue_count_q  (queue_count_q),
    .queue_pop_words(queue_pop_words),
    .out_last_beat  (out_last_beat),
    .queue_push     (queue_push),
    .queue_pop      (queue_pop)
);

bind kr_det_core kr_det_core_checker u_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .bank_core_write_en   (|bank_core_write_en),
    .bank_core_write_slot (bank_core_write_slot),
    .core_bank_writable   (core_bank_writable),
    .bank_core_read_en    (bank_core_read_en),
    .bank_core_read_slot  (bank_core_read_slot),
    .bank_core_read_block (bank_core_read_block),
    .bank_core_release    (bank_core_release),
    .core_bank_blocks_done(core_bank_blocks_done),
    .seg_active_q         (seg_active_q),
    .read_valid           ({read_step[2].valid, read_step[1].valid, read_step[0].valid}),
    .read_masked          ({read_step[2].masked, read_step[1].masked, read_step[0].masked}),
    .read_slot            ({read_step[2].slot, read_step[1].slot, read_step[0].slot}),
    .read_position        ({read_step[2].position, read_step[1].position, read_step[0].position}),
    .slot_blocks          (slot_blocks_q),
    .tail_active_q        (tail_active_q),
    .seg_slot_q           (seg_slot_q),
    .tail_slot_q          (tail_slot_q),
    .table_valid          ({table_step[2].valid, table_step[1].valid, table_step[0].valid}),
    .table_init           ({table_step[2].init, table_step[1].init, table_step[0].init}),
    .table_slot           ({table_step[2].slot, table_step[1].slot, table_step[0].slot}),
    .table_target         (table_target_q),
    .slot_target          ({slot_info_q[1].target, slot_info_q[0].target})
);

bind kr_det_acs kr_det_acs_checker #(
    .STATES    (STATES),
    .METRIC_W  (METRIC_W),
    .SPREAD_MAX(SPREAD_MAX)
) u_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .metric_q(metric_q)
);
