// LDPC decoder: layered normalized min-sum over DEC_CPC circulants per cycle
//
// Posteriors and a copy of the channel LLRs sit in one bank per circulant
// slot. Each issued column is read, rotated into the frame of its layer and
// passed through the check-node lanes. Once the whole layer has been seen,
// the new messages are applied and the posterior is written back in the
// layer's frame, so no rotation is needed on the write side.
module kr_ldpc
  import kr_pkg::*;
  import kr_code_pkg::*;
#(
    parameter int unsigned LLR_W   = 6,
    parameter int unsigned DEC_CPC = 2
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // round command
    input  logic                                         sched_ldpc_start,
    input  logic [        2:0]                           sched_ldpc_local_iters,
    input  logic                                         sched_ldpc_abort,
    output logic                                         ldpc_sched_busy,
    output logic                                         ldpc_sched_done,
    output logic                                         ldpc_sched_converged,
    output logic [        2:0]                           ldpc_sched_iters,
    // channel LLR load
    output logic                                         ldpc_ilv_load_req,
    input  logic                                         ilv_ldpc_load_valid,
    input  logic [        7:0]                           ilv_ldpc_load_circ,
    input  logic [DEC_CPC-1:0][CIRC_BITS-1:0][LLR_W-1:0] ilv_ldpc_load_llr,
    // extrinsic export
    output logic                                         ldpc_ilv_export_valid,
    output logic [        7:0]                           ldpc_ilv_export_circ,
    output logic [DEC_CPC-1:0][CIRC_BITS-1:0][LLR_W-1:0] ldpc_ilv_export_llr,
    input  logic                                         ilv_ldpc_export_ready,
    // hard decisions
    output logic                                         ldpc_sched_hd_valid,
    output logic [        7:0]                           ldpc_sched_hd_circ,
    output logic [DEC_CPC-1:0][CIRC_BITS-1:0]            ldpc_sched_hd,
    input  logic                                         sched_ldpc_hd_ready
);

  // Issue cycles of a layer: the longest column list of one slot in any row.
  // The table is copied into a local array first because elaboration is far
  // slower on the package constant.
  function automatic int unsigned layer_cycles();
    shortint     shifts  [CODE_ROWS][CODE_COLS];
    int unsigned longest;
    int unsigned count;
    shifts  = BASE_SHIFT;
    longest = 0;
    for (int row = 0; row < int'(CODE_ROWS); row++) begin
      for (int slot = 0; slot < int'(DEC_CPC); slot++) begin
        count = 0;
        for (int col = slot; col < int'(CODE_COLS); col += int'(DEC_CPC)) begin
          if (shifts[row][col] >= 0 && col != int'(SHORT_CIRC)) begin
            count++;
          end
        end
        if (count > longest) begin
          longest = count;
        end
      end
    end
    return longest;
  endfunction

  localparam int unsigned LAYER_CYCLES = layer_cycles();
  localparam int unsigned ENTRIES = CODE_ROWS * LAYER_CYCLES;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned Q_DEPTH = 1 << $clog2(LAYER_CYCLES);
  localparam int unsigned QSLOT_W = $clog2(Q_DEPTH);
  localparam int unsigned WORDS = CODE_CIRCS / DEC_CPC;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned IDX_W = $clog2(LAYER_CYCLES * DEC_CPC);
  localparam int unsigned LAYER_W = $clog2(CODE_ROWS);
  localparam int unsigned POST_W = LLR_W + 2;
  localparam int unsigned MAG_W = LLR_W;
  localparam int unsigned QBUF_W = POST_W + 1;
  localparam int unsigned MINIMA_W = 2 * MAG_W + IDX_W;
  localparam int unsigned OUT_DEPTH = 6;

  // Control
  logic                                            load_write;
  logic [  DEC_CPC-1:0]                            post_read_en;
  logic [  DEC_CPC-1:0][   WORD_W-1:0]             post_read_addr_early;
  logic                                            minima_read_en;
  logic [  LAYER_W-1:0]                            minima_read_addr;
  logic                                            rotate_valid;
  logic [  DEC_CPC-1:0][          7:0]             rotate_amount;
  logic                                            sign_read_en;
  logic [  ENTRY_W-1:0]                            sign_read_addr_early;
  logic                                            row_old_load;
  logic                                            old_msg_en;
  logic [  DEC_CPC-1:0]                            old_msg_zero;
  logic [  DEC_CPC-1:0][    IDX_W-1:0]             old_msg_index;
  logic                                            channel_read_en;
  logic [  DEC_CPC-1:0][   WORD_W-1:0]             channel_read_addr;
  logic                                            update_en_s3;
  logic                                            out_en_s3;
  logic [  DEC_CPC-1:0]                            out_zero_s3;
  logic [          7:0]                            out_beat_s3;
  logic                                            out_hd_mode;
  logic                                            update_en_s4;
  logic                                            layer_first_s4;
  logic                                            layer_last_s4;
  logic [  DEC_CPC-1:0]                            slot_valid_s4;
  logic [  QSLOT_W-1:0]                            qbuf_write_addr;
  logic                                            update_en_s5;
  logic                                            layer_first_s5;
  logic                                            layer_last_s5;
  logic [  DEC_CPC-1:0]                            slot_valid_s5;
  logic [  DEC_CPC-1:0][    IDX_W-1:0]             slot_index_s5;
  logic                                            layer_fail;
  logic                                            minima_write_en;
  logic [  LAYER_W-1:0]                            minima_write_addr;
  logic                                            qbuf_read_en;
  logic [  QSLOT_W-1:0]                            qbuf_read_addr;
  logic                                            qbuf_data_en;
  logic                                            new_msg_en;
  logic [  DEC_CPC-1:0]                            new_msg_valid;
  logic [  DEC_CPC-1:0][    IDX_W-1:0]             new_msg_index;
  logic [  DEC_CPC-1:0]                            post_write_en;
  logic [  DEC_CPC-1:0][   WORD_W-1:0]             post_write_addr_early;
  logic                                            sign_write_en;
  logic [  ENTRY_W-1:0]                            sign_write_addr_early;
  logic [  DEC_CPC-1:0]                            hd_changed;
  logic                                            out_pop;
  logic                                            out_flush;

  // Datapath
  logic [  DEC_CPC-1:0][CIRC_BITS-1:0][ LLR_W-1:0] load_llr;
  logic [  DEC_CPC-1:0][CIRC_BITS-1:0][POST_W-1:0] post_read_data;
  logic [  DEC_CPC-1:0][CIRC_BITS-1:0][POST_W-1:0] post_s3;
  logic [  DEC_CPC-1:0][CIRC_BITS-1:0][ LLR_W-1:0] channel_s3;
  logic [  DEC_CPC-1:0][CIRC_BITS-1:0]             sign_read_data;
  logic [  DEC_CPC-1:0][CIRC_BITS-1:0]             sign_write_data;
  logic [CIRC_BITS-1:0][ MINIMA_W-1:0]             minima_read_data;
  logic [CIRC_BITS-1:0][ MINIMA_W-1:0]             minima_write_data;
  logic [  DEC_CPC-1:0][CIRC_BITS-1:0][QBUF_W-1:0] qbuf_write_data;
  logic [  DEC_CPC-1:0][CIRC_BITS-1:0][QBUF_W-1:0] qbuf_read_data;
  logic [  DEC_CPC-1:0][CIRC_BITS-1:0]             hd_s4;
  logic [  DEC_CPC-1:0][CIRC_BITS-1:0][ MAG_W-1:0] magnitude_s5;
  logic [  DEC_CPC-1:0][CIRC_BITS-1:0]             sign_s5;
  logic [  DEC_CPC-1:0][CIRC_BITS-1:0][POST_W-1:0] post_new;
  logic [CIRC_BITS-1:0][    MAG_W-1:0]             old_min1;
  logic [CIRC_BITS-1:0][    MAG_W-1:0]             old_min2;
  logic [CIRC_BITS-1:0][    IDX_W-1:0]             old_index;
  logic [CIRC_BITS-1:0][    MAG_W-1:0]             final_min1;
  logic [CIRC_BITS-1:0][    MAG_W-1:0]             final_min2;
  logic [CIRC_BITS-1:0][    IDX_W-1:0]             final_index;
  logic [CIRC_BITS-1:0]                            final_sign;
  logic [   WORD_W-1:0]                            load_addr;
  logic                                            load_valid_q;
  logic [  DEC_CPC-1:0][CIRC_BITS-1:0][ LLR_W-1:0] load_llr_q;
  logic                                            channel_en_q;
  logic                                            channel_we_q;
  logic [  DEC_CPC-1:0][   WORD_W-1:0]             channel_addr_q;

  kr_ldpc_ctrl #(
      .DEC_CPC     (DEC_CPC),
      .LAYER_CYCLES(LAYER_CYCLES)
  ) u_ctrl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sched_ldpc_start      (sched_ldpc_start),
      .sched_ldpc_local_iters(sched_ldpc_local_iters),
      .sched_ldpc_abort      (sched_ldpc_abort),
      .ldpc_sched_busy       (ldpc_sched_busy),
      .ldpc_sched_done       (ldpc_sched_done),
      .ldpc_sched_converged  (ldpc_sched_converged),
      .ldpc_sched_iters      (ldpc_sched_iters),
      .ldpc_ilv_load_req     (ldpc_ilv_load_req),
      .ilv_ldpc_load_valid   (ilv_ldpc_load_valid),
      .load_write            (load_write),
      .post_read_en          (post_read_en),
      .post_read_addr_early  (post_read_addr_early),
      .minima_read_en        (minima_read_en),
      .minima_read_addr      (minima_read_addr),
      .rotate_valid          (rotate_valid),
      .rotate_amount         (rotate_amount),
      .sign_read_en          (sign_read_en),
      .sign_read_addr_early  (sign_read_addr_early),
      .row_old_load          (row_old_load),
      .old_msg_en            (old_msg_en),
      .old_msg_zero          (old_msg_zero),
      .old_msg_index         (old_msg_index),
      .channel_read_en       (channel_read_en),
      .channel_read_addr     (channel_read_addr),
      .update_en_s3          (update_en_s3),
      .out_en_s3             (out_en_s3),
      .out_zero_s3           (out_zero_s3),
      .out_beat_s3           (out_beat_s3),
      .out_hd_mode           (out_hd_mode),
      .update_en_s4          (update_en_s4),
      .layer_first_s4        (layer_first_s4),
      .layer_last_s4         (layer_last_s4),
      .slot_valid_s4         (slot_valid_s4),
      .qbuf_write_addr       (qbuf_write_addr),
      .update_en_s5          (update_en_s5),
      .layer_first_s5        (layer_first_s5),
      .layer_last_s5         (layer_last_s5),
      .slot_valid_s5         (slot_valid_s5),
      .slot_index_s5         (slot_index_s5),
      .layer_fail            (layer_fail),
      .minima_write_en       (minima_write_en),
      .minima_write_addr     (minima_write_addr),
      .qbuf_read_en          (qbuf_read_en),
      .qbuf_read_addr        (qbuf_read_addr),
      .qbuf_data_en          (qbuf_data_en),
      .new_msg_en            (new_msg_en),
      .new_msg_valid         (new_msg_valid),
      .new_msg_index         (new_msg_index),
      .post_write_en         (post_write_en),
      .post_write_addr_early (post_write_addr_early),
      .sign_write_en         (sign_write_en),
      .sign_write_addr_early (sign_write_addr_early),
      .hd_changed            (hd_changed),
      .out_pop               (out_pop),
      .out_flush             (out_flush)
  );

  // Load data: the unused most negative code is taken as -LMAX
  assign load_addr = WORD_W'(ilv_ldpc_load_circ / 8'(DEC_CPC));

  always_comb begin
    for (int slot = 0; slot < int'(DEC_CPC); slot++) begin
      for (int lane = 0; lane < int'(CIRC_BITS); lane++) begin
        if (ilv_ldpc_load_llr[slot][lane] == {1'b1, {(LLR_W - 1) {1'b0}}}) begin
          load_llr[slot][lane] = {1'b1, {(LLR_W - 2) {1'b0}}, 1'b1};
        end else begin
          load_llr[slot][lane] = ilv_ldpc_load_llr[slot][lane];
        end
      end
    end
  end

  // Load beats and the channel LLR port are registered, so the RAM
  // enables, bank selects and addresses come straight from flops. A load
  // write lands one cycle after its beat, still ahead of the first read.
  // The posterior RAMs register their write address themselves, so they
  // take it from the beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_q <= 1'b0;
      channel_en_q <= 1'b0;
      channel_we_q <= 1'b0;
    end else begin
      load_valid_q <= load_write;
      channel_en_q <= load_write || channel_read_en;
      channel_we_q <= load_write;
    end
  end

  always_ff @(posedge clk) begin
    if (load_write) begin
      load_llr_q <= load_llr;
    end
    if (load_write || channel_read_en) begin
      for (int slot = 0; slot < int'(DEC_CPC); slot++) begin
        channel_addr_q[slot] <= load_write ? load_addr : channel_read_addr[slot];
      end
    end
  end

  // Slot banks
  for (genvar slot = 0; slot < int'(DEC_CPC); slot++) begin : g_slot
    logic [   WORD_W-1:0]             write_addr_early;
    logic [CIRC_BITS-1:0][POST_W-1:0] post_write_data;

    // Write address a cycle ahead, from the load beat or the pipeline
    assign write_addr_early = load_write ? load_addr : post_write_addr_early[slot];

    always_comb begin
      for (int lane = 0; lane < int'(CIRC_BITS); lane++) begin
        post_write_data[lane] = load_valid_q ? POST_W'($signed(load_llr_q[slot][lane])) :
            post_new[slot][lane];
      end
    end

    kr_ram_1r1w #(
        .WIDTH     (CIRC_BITS * POST_W),
        .DEPTH     (WORDS),
        .EARLY_ADDR(1'b1)
    ) u_post_ram (
        .clk       (clk),
        .write_en  (load_valid_q || post_write_en[slot]),
        .write_addr(write_addr_early),
        .write_data(post_write_data),
        .read_en   (post_read_en[slot]),
        .read_addr (post_read_addr_early[slot]),
        .read_data (post_read_data[slot])
    );

    kr_ram_1rw #(
        .WIDTH(CIRC_BITS * LLR_W),
        .DEPTH(WORDS)
    ) u_channel_ram (
        .clk  (clk),
        .en   (channel_en_q),
        .we   (channel_we_q),
        .addr (channel_addr_q[slot]),
        .wdata(load_llr_q[slot]),
        .rdata(channel_s3[slot])
    );

    kr_ldpc_rotate #(
        .WIDTH(POST_W)
    ) u_rotate (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (rotate_valid),
        .in_amount(rotate_amount[slot]),
        .in_data  (post_read_data[slot]),
        .out_data (post_s3[slot])
    );

    kr_ldpc_vnu #(
        .LLR_W(LLR_W),
        .IDX_W(IDX_W)
    ) u_vnu (
        .clk            (clk),
        .old_msg_en     (old_msg_en),
        .old_msg_zero   (old_msg_zero[slot]),
        .old_msg_index  (old_msg_index[slot]),
        .old_min1       (old_min1),
        .old_min2       (old_min2),
        .old_index      (old_index),
        .old_sign       (sign_read_data[slot]),
        .update_en_s3   (update_en_s3),
        .post_s3        (post_s3[slot]),
        .update_en_s4   (update_en_s4),
        .qbuf_write_data(qbuf_write_data[slot]),
        .hd_s4          (hd_s4[slot]),
        .magnitude_s5   (magnitude_s5[slot]),
        .sign_s5        (sign_s5[slot]),
        .qbuf_data_en   (qbuf_data_en),
        .qbuf_read_data (qbuf_read_data[slot]),
        .new_msg_en     (new_msg_en),
        .new_msg_valid  (new_msg_valid[slot]),
        .new_msg_index  (new_msg_index[slot]),
        .final_min1     (final_min1),
        .final_min2     (final_min2),
        .final_index    (final_index),
        .final_sign     (final_sign),
        .post_new       (post_new[slot]),
        .msg_sign_new   (sign_write_data[slot]),
        .hd_changed     (hd_changed[slot])
    );
  end

  // Check messages: signs per issue slot, minima per layer
  kr_ram_1r1w #(
      .WIDTH     (DEC_CPC * CIRC_BITS),
      .DEPTH     (ENTRIES),
      .EARLY_ADDR(1'b1)
  ) u_sign_ram (
      .clk       (clk),
      .write_en  (sign_write_en),
      .write_addr(sign_write_addr_early),
      .write_data(sign_write_data),
      .read_en   (sign_read_en),
      .read_addr (sign_read_addr_early),
      .read_data (sign_read_data)
  );

  kr_ram_1r1w #(
      .WIDTH(CIRC_BITS * MINIMA_W),
      .DEPTH(CODE_ROWS)
  ) u_minima_ram (
      .clk       (clk),
      .write_en  (minima_write_en),
      .write_addr(minima_write_addr),
      .write_data(minima_write_data),
      .read_en   (minima_read_en),
      .read_addr (minima_read_addr),
      .read_data (minima_read_data)
  );

  // Q of the layer in flight, kept until the layer's minima are known
  kr_ram_1r1w #(
      .WIDTH(DEC_CPC * CIRC_BITS * QBUF_W),
      .DEPTH(Q_DEPTH)
  ) u_qbuf_ram (
      .clk       (clk),
      .write_en  (update_en_s4),
      .write_addr(qbuf_write_addr),
      .write_data(qbuf_write_data),
      .read_en   (qbuf_read_en),
      .read_addr (qbuf_read_addr),
      .read_data (qbuf_read_data)
  );

  kr_ldpc_cnu #(
      .LLR_W  (LLR_W),
      .DEC_CPC(DEC_CPC),
      .IDX_W  (IDX_W)
  ) u_cnu (
      .clk              (clk),
      .row_old_load     (row_old_load),
      .minima_read_data (minima_read_data),
      .old_min1         (old_min1),
      .old_min2         (old_min2),
      .old_index        (old_index),
      .update_en_s4     (update_en_s4),
      .layer_first_s4   (layer_first_s4),
      .layer_last_s4    (layer_last_s4),
      .slot_valid_s4    (slot_valid_s4),
      .hd_s4            (hd_s4),
      .layer_fail       (layer_fail),
      .update_en_s5     (update_en_s5),
      .layer_first_s5   (layer_first_s5),
      .layer_last_s5    (layer_last_s5),
      .slot_valid_s5    (slot_valid_s5),
      .slot_index_s5    (slot_index_s5),
      .magnitude_s5     (magnitude_s5),
      .sign_s5          (sign_s5),
      .final_min1       (final_min1),
      .final_min2       (final_min2),
      .final_index      (final_index),
      .final_sign       (final_sign),
      .minima_write_data(minima_write_data)
  );

  kr_ldpc_out #(
      .LLR_W  (LLR_W),
      .DEC_CPC(DEC_CPC),
      .DEPTH  (OUT_DEPTH)
  ) u_out (
      .clk                  (clk),
      .rst_n                (rst_n),
      .out_en_s3            (out_en_s3),
      .out_zero_s3          (out_zero_s3),
      .out_beat_s3          (out_beat_s3),
      .out_hd_mode          (out_hd_mode),
      .out_flush            (out_flush),
      .post_s3              (post_s3),
      .channel_s3           (channel_s3),
      .out_pop              (out_pop),
      .ldpc_ilv_export_valid(ldpc_ilv_export_valid),
      .ldpc_ilv_export_circ (ldpc_ilv_export_circ),
      .ldpc_ilv_export_llr  (ldpc_ilv_export_llr),
      .ilv_ldpc_export_ready(ilv_ldpc_export_ready),
      .ldpc_sched_hd_valid  (ldpc_sched_hd_valid),
      .ldpc_sched_hd_circ   (ldpc_sched_hd_circ),
      .ldpc_sched_hd        (ldpc_sched_hd),
      .sched_ldpc_hd_ready  (sched_ldpc_hd_ready)
  );

endmodule
