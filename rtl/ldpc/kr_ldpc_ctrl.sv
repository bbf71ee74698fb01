// LDPC decoder control: round state machine, layer schedule and stage controls
//
// A round loads the channel LLRs, then issues the layer schedule once per
// iteration and follows each entry down a fixed-length control pipeline that
// tells the datapath what to do at every stage. The early-stop decision of an
// iteration comes back from the write stage while the next iteration is
// already issuing, and stops its posterior writes if the round converged.
module kr_ldpc_ctrl
  import kr_pkg::*;
  import kr_code_pkg::*;
#(
    parameter  int unsigned DEC_CPC      = 2,
    parameter  int unsigned LAYER_CYCLES = 16,
    localparam int unsigned ENTRIES      = CODE_ROWS * LAYER_CYCLES,
    localparam int unsigned ENTRY_W      = $clog2(ENTRIES),
    localparam int unsigned Q_DEPTH      = 1 << $clog2(LAYER_CYCLES),
    localparam int unsigned QSLOT_W      = $clog2(Q_DEPTH),
    localparam int unsigned WORDS        = CODE_CIRCS / DEC_CPC,
    localparam int unsigned WORD_W       = $clog2(WORDS),
    localparam int unsigned IDX_W        = $clog2(LAYER_CYCLES * DEC_CPC),
    localparam int unsigned LAYER_W      = $clog2(CODE_ROWS),
    localparam int unsigned OUT_DEPTH    = 6
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // round command
    input  logic                           sched_ldpc_start,
    input  logic [        2:0]             sched_ldpc_local_iters,
    input  logic                           sched_ldpc_abort,
    output logic                           ldpc_sched_busy,
    output logic                           ldpc_sched_done,
    output logic                           ldpc_sched_converged,
    output logic [        2:0]             ldpc_sched_iters,
    // load
    output logic                           ldpc_ilv_load_req,
    input  logic                           ilv_ldpc_load_valid,
    output logic                           load_write,
    // stage 0
    output logic [DEC_CPC-1:0]             post_read_en,
    output logic [DEC_CPC-1:0][WORD_W-1:0] post_read_addr_early,
    output logic                           minima_read_en,
    output logic [LAYER_W-1:0]             minima_read_addr,
    // stage 1
    output logic                           rotate_valid,
    output logic [DEC_CPC-1:0][       7:0] rotate_amount,
    output logic                           sign_read_en,
    output logic [ENTRY_W-1:0]             sign_read_addr_early,
    output logic                           row_old_load,
    output logic                           channel_read_en,
    output logic [DEC_CPC-1:0][WORD_W-1:0] channel_read_addr,
    // stage 2
    output logic                           old_msg_en,
    output logic [DEC_CPC-1:0]             old_msg_zero,
    output logic [DEC_CPC-1:0][ IDX_W-1:0] old_msg_index,
    // stage 3
    output logic                           update_en_s3,
    output logic                           out_en_s3,
    output logic [DEC_CPC-1:0]             out_zero_s3,
    output logic [        7:0]             out_beat_s3,
    output logic                           out_hd_mode,
    // stage 4
    output logic                           update_en_s4,
    output logic                           layer_first_s4,
    output logic                           layer_last_s4,
    output logic [DEC_CPC-1:0]             slot_valid_s4,
    output logic [QSLOT_W-1:0]             qbuf_write_addr,
    // stage 5
    output logic                           update_en_s5,
    output logic                           layer_first_s5,
    output logic                           layer_last_s5,
    output logic [DEC_CPC-1:0]             slot_valid_s5,
    output logic [DEC_CPC-1:0][ IDX_W-1:0] slot_index_s5,
    input  logic                           layer_fail,
    // stage 6
    output logic                           minima_write_en,
    output logic [LAYER_W-1:0]             minima_write_addr,
    // second pass over the layer
    output logic                           qbuf_read_en,
    output logic [QSLOT_W-1:0]             qbuf_read_addr,
    output logic                           qbuf_data_en,
    output logic                           new_msg_en,
    output logic [DEC_CPC-1:0]             new_msg_valid,
    output logic [DEC_CPC-1:0][ IDX_W-1:0] new_msg_index,
    output logic [DEC_CPC-1:0]             post_write_en,
    output logic [DEC_CPC-1:0][WORD_W-1:0] post_write_addr_early,
    output logic                           sign_write_en,
    output logic [ENTRY_W-1:0]             sign_write_addr_early,
    input  logic [DEC_CPC-1:0]             hd_changed,
    // output buffer
    input  logic                           out_pop,
    output logic                           out_flush
);

  localparam int unsigned LAST_STAGE = LAYER_CYCLES + 6;
  localparam int unsigned LOAD_BEATS = WORDS;
  localparam int unsigned EXPORT_BEATS = WORDS;
  localparam int unsigned HD_BEATS = (PAYLOAD_CIRCS + DEC_CPC - 1) / DEC_CPC;
  // The schedule ROM and the export rotations have a row for every value of
  // their index, so that indexes that never occur read as zero and not as x
  localparam int unsigned ROM_ROWS = 1 << ENTRY_W;
  localparam int unsigned COL_VALUES = 1 << 8;

  // One column slot of the schedule
  typedef struct packed {
    logic       valid;
    logic [7:0] col;
    logic [7:0] rot_first;
    logic [7:0] rot_next;
  } slot_t;

  typedef slot_t [DEC_CPC-1:0] entry_slots_t;
  typedef entry_slots_t [LAYER_CYCLES-1:0] row_slots_t;

  // Schedule of one layer. The column that the next layer shares goes first
  // and the one shared with the previous layer goes last, so that the
  // dual-diagonal columns are written before the next layer reads them. The
  // rotation takes the posterior from the frame of the previous row of the
  // column to this row; in the first iteration a column still in natural
  // order needs the full shift. The table is copied into a local array
  // first because elaboration is far slower on the package constant.
  function automatic row_slots_t row_schedule(input int row);
    row_slots_t result;
    shortint    shifts     [CODE_ROWS][CODE_COLS];
    int         early_col;
    int         late_col;
    int         next_pos;
    int         pos;
    int         prev_row;
    int         first_row;
    int         shift;
    int         prev_shift;
    shifts    = BASE_SHIFT;
    result    = '0;
    early_col = (row < int'(CODE_ROWS) - 1) ? int'(INFO_CIRCS) + 1 + row : int'(INFO_CIRCS);
    late_col  = (row > 0) ? int'(INFO_CIRCS) + row : int'(INFO_CIRCS);
    for (int slot = 0; slot < int'(DEC_CPC); slot++) begin
      next_pos = ((early_col % int'(DEC_CPC)) == slot) ? 1 : 0;
      for (int col = slot; col < int'(CODE_COLS); col += int'(DEC_CPC)) begin
        if (shifts[row][col] >= 0 && col != int'(SHORT_CIRC)) begin
          if (col == early_col) begin
            pos = 0;
          end else if (col == late_col) begin
            pos = int'(LAYER_CYCLES) - 1;
          end else begin
            pos = next_pos;
            next_pos++;
          end
          prev_row  = row;
          first_row = row;
          for (int back = 1; back < int'(CODE_ROWS); back++) begin
            if (prev_row == row && shifts[(row+int'(CODE_ROWS)-back)%int'(CODE_ROWS)][col] >= 0)
            begin
              prev_row = (row + int'(CODE_ROWS) - back) % int'(CODE_ROWS);
            end
          end
          for (int up = 0; up < row; up++) begin
            if (first_row == row && shifts[up][col] >= 0) begin
              first_row = up;
            end
          end
          shift = int'(shifts[row][col]);
          prev_shift = int'(shifts[prev_row][col]);
          result[pos][slot].valid = 1'b1;
          result[pos][slot].col = 8'(col);
          result[pos][slot].rot_next = 8'((shift - prev_shift + int'(CIRC_BITS)) % int'(CIRC_BITS));
          result[pos][slot].rot_first = (first_row == row) ? 8'(shift) : result[pos][slot].rot_next;
        end
      end
    end
    return result;
  endfunction

  // Rotation from the frame of the last row of a column back to natural order
  function automatic logic [COL_VALUES-1:0][7:0] export_rotation();
    logic    [COL_VALUES-1:0][7:0] result;
    shortint                       shifts [CODE_ROWS][CODE_COLS];
    shifts = BASE_SHIFT;
    result = '0;
    for (int col = 0; col < int'(CODE_COLS); col++) begin
      for (int row = 0; row < int'(CODE_ROWS); row++) begin
        if (shifts[row][col] >= 0) begin
          result[col] = 8'((int'(CIRC_BITS) - int'(shifts[row][col])) % int'(CIRC_BITS));
        end
      end
    end
    return result;
  endfunction

  localparam logic [COL_VALUES-1:0][7:0] EXPORT_ROT = export_rotation();

  entry_slots_t schedule_rom[ROM_ROWS];

  for (genvar row = 0; row < int'(CODE_ROWS); row++) begin : g_rom_row
    localparam row_slots_t ROW_SLOTS = row_schedule(row);
    for (genvar pos = 0; pos < int'(LAYER_CYCLES); pos++) begin : g_rom_pos
      assign schedule_rom[row*LAYER_CYCLES+pos] = ROW_SLOTS[pos];
    end
  end

  for (genvar entry = ENTRIES; entry < ROM_ROWS; entry++) begin : g_rom_spare
    assign schedule_rom[entry] = '0;
  end

  // Control pipeline entry
  typedef struct packed {
    logic                    out;
    logic [2:0]              iter;
    logic                    first;
    logic                    last;
    logic                    iter_last;
    logic [LAYER_W-1:0]      layer;
    logic [IDX_W-1:0]        base_index;
    logic [ENTRY_W-1:0]      entry;
    logic [QSLOT_W-1:0]      qslot;
    logic [7:0]              beat;
    logic [DEC_CPC-1:0]      slot_valid;
    logic [DEC_CPC-1:0][7:0] col;
    logic [DEC_CPC-1:0][7:0] rot;
  } ctl_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD,
    ST_ITER,
    ST_DRAIN,
    ST_OUTPUT,
    ST_ABORT
  } state_e;

  state_e                                  state_q;
  logic                                    loading_q;
  logic         [                     2:0] max_iters_q;
  logic         [                     7:0] load_count_q;
  logic                                    issue_active_q;
  logic         [             ENTRY_W-1:0] issue_entry_q;
  logic         [             LAYER_W-1:0] issue_layer_q;
  logic         [$clog2(LAYER_CYCLES)-1:0] issue_pos_q;
  logic         [                     2:0] issue_iter_q;
  logic         [             QSLOT_W-1:0] issue_qslot_q;
  logic         [                     7:0] out_beat_q;
  logic         [                     3:0] out_credit_q;
  logic                                    result_converged_q;
  logic         [                     2:0] result_iters_q;
  logic                                    stop_writes_q;
  logic                                    syn_fail_run_q;
  logic                                    syn_fail_iter_q;
  logic                                    changed_run_q;
  logic                                    done_q;

  ctl_t                                    issue;
  logic                                    issue_valid;
  ctl_t                                    fetch_q;
  logic                                    fetch_valid_q;
  ctl_t                                    ctl_q              [1:LAST_STAGE];
  logic                                    ctl_valid_q        [1:LAST_STAGE];
  logic                                    pipe_busy;
  logic                                    issue_now;
  logic                                    out_issue_now;
  logic                                    last_load_beat;
  logic                                    decide;
  logic                                    decide_converged;
  logic         [                     7:0] out_beats;
  logic         [                     2:0] local_iters_max;
  entry_slots_t                            rom_slots;

  // Iteration limit, 0 and values above 4 mean 4
  assign local_iters_max =
      (sched_ldpc_local_iters == 3'd0 || sched_ldpc_local_iters > 3'(LOCAL_ITERS_MAX)) ?
      3'(LOCAL_ITERS_MAX) : sched_ldpc_local_iters;

  assign out_beats = out_hd_mode ? 8'(HD_BEATS) : 8'(EXPORT_BEATS);
  assign last_load_beat = state_q == ST_LOAD && ilv_ldpc_load_valid &&
      load_count_q == 8'(LOAD_BEATS - 1);

  // Issue of layer entries and output beats
  assign issue_now = state_q == ST_ITER && issue_active_q;
  assign out_issue_now = state_q == ST_OUTPUT && out_beat_q < out_beats &&
      out_credit_q < 4'(OUT_DEPTH);
  assign rom_slots = schedule_rom[issue_entry_q];

  always_comb begin
    issue            = '0;
    issue_valid      = 1'b0;
    issue.iter       = issue_iter_q;
    issue.layer      = issue_layer_q;
    issue.entry      = issue_entry_q;
    issue.qslot      = issue_qslot_q;
    issue.base_index = IDX_W'(issue_pos_q * DEC_CPC);
    issue.first      = issue_pos_q == '0;
    issue.last       = issue_pos_q == $bits(issue_pos_q)'(LAYER_CYCLES - 1);
    issue.iter_last  = issue.last && issue_layer_q == LAYER_W'(CODE_ROWS - 1);
    issue.beat       = out_beat_q;
    if (issue_now) begin
      issue_valid = 1'b1;
      for (int slot = 0; slot < int'(DEC_CPC); slot++) begin
        issue.slot_valid[slot] = rom_slots[slot].valid;
        issue.col[slot] = rom_slots[slot].col;
        issue.rot[slot]        = (issue_iter_q == 3'd1) ? rom_slots[slot].rot_first :
            rom_slots[slot].rot_next;
      end
    end else if (out_issue_now) begin
      issue_valid = 1'b1;
      issue.out   = 1'b1;
      for (int slot = 0; slot < int'(DEC_CPC); slot++) begin
        issue.col[slot] = 8'(int'(out_beat_q) * int'(DEC_CPC) + slot);
        issue.slot_valid[slot] = issue.col[slot] != 8'(SHORT_CIRC) &&
            issue.col[slot] < 8'(out_hd_mode ? PAYLOAD_CIRCS : CODE_CIRCS);
        issue.rot[slot] = EXPORT_ROT[issue.col[slot]];
      end
    end
  end

  // Schedule fetch. The ROM word, the minima read controls and the posterior
  // read enables are registered here, so the ROM has a cycle of its own. The
  // posterior RAMs register their read addresses themselves, one copy per
  // macro bank, so they get the columns of the issue cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q  <= 1'b0;
      post_read_en   <= '0;
      minima_read_en <= 1'b0;
    end else begin
      fetch_valid_q  <= issue_valid;
      minima_read_en <= issue_now && issue.first;
      for (int slot = 0; slot < int'(DEC_CPC); slot++) begin
        post_read_en[slot] <= issue_valid && issue.slot_valid[slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      fetch_q          <= issue;
      minima_read_addr <= issue.layer;
    end
  end

  always_comb begin
    for (int slot = 0; slot < int'(DEC_CPC); slot++) begin
      post_read_addr_early[slot] = WORD_W'(issue.col[slot] / 8'(DEC_CPC));
    end
  end

  // Control pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= int'(LAST_STAGE); stage++) begin
        ctl_valid_q[stage] <= 1'b0;
      end
    end else begin
      ctl_valid_q[1] <= fetch_valid_q;
      for (int stage = 2; stage <= int'(LAST_STAGE); stage++) begin
        ctl_valid_q[stage] <= ctl_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_valid_q) begin
      ctl_q[1] <= fetch_q;
    end
    for (int stage = 2; stage <= int'(LAST_STAGE); stage++) begin
      if (ctl_valid_q[stage-1]) begin
        ctl_q[stage] <= ctl_q[stage-1];
      end
    end
  end

  always_comb begin
    pipe_busy = fetch_valid_q;
    for (int stage = 1; stage <= int'(LAST_STAGE); stage++) begin
      pipe_busy |= ctl_valid_q[stage];
    end
  end

  // Early stop, made when the last entry of an iteration is written
  assign decide = ctl_valid_q[LAST_STAGE] && !ctl_q[LAST_STAGE].out &&
      ctl_q[LAST_STAGE].iter_last && !stop_writes_q && state_q == ST_ITER;
  assign decide_converged = !syn_fail_iter_q && !changed_run_q && !(|hd_changed);

  // Round state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q            <= ST_IDLE;
      loading_q          <= 1'b0;
      max_iters_q        <= 3'd0;
      load_count_q       <= 8'd0;
      issue_active_q     <= 1'b0;
      issue_entry_q      <= '0;
      issue_layer_q      <= '0;
      issue_pos_q        <= '0;
      issue_iter_q       <= 3'd0;
      issue_qslot_q      <= '0;
      out_beat_q         <= 8'd0;
      result_converged_q <= 1'b0;
      result_iters_q     <= 3'd0;
      stop_writes_q      <= 1'b0;
      done_q             <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (issue_now) begin
        issue_qslot_q <= issue_qslot_q + 1'b1;
        if (issue_pos_q == $bits(issue_pos_q)'(LAYER_CYCLES - 1)) begin
          issue_pos_q <= '0;
          if (issue_layer_q == LAYER_W'(CODE_ROWS - 1)) begin
            issue_layer_q <= '0;
            issue_entry_q <= '0;
            issue_iter_q  <= issue_iter_q + 1'b1;
            if (issue_iter_q == max_iters_q) begin
              issue_active_q <= 1'b0;
            end
          end else begin
            issue_layer_q <= issue_layer_q + 1'b1;
            issue_entry_q <= issue_entry_q + 1'b1;
          end
        end else begin
          issue_pos_q   <= issue_pos_q + 1'b1;
          issue_entry_q <= issue_entry_q + 1'b1;
        end
      end
      if (out_issue_now) begin
        out_beat_q <= out_beat_q + 1'b1;
      end
      unique case (state_q)
        ST_IDLE: begin
          if (sched_ldpc_start) begin
            state_q            <= ST_LOAD;
            loading_q          <= 1'b1;
            max_iters_q        <= local_iters_max;
            load_count_q       <= 8'd0;
            result_converged_q <= 1'b0;
            result_iters_q     <= 3'd0;
            stop_writes_q      <= 1'b0;
          end
        end
        ST_LOAD: begin
          if (ilv_ldpc_load_valid) begin
            load_count_q <= load_count_q + 1'b1;
          end
          if (last_load_beat) begin
            state_q        <= ST_ITER;
            loading_q      <= 1'b0;
            issue_active_q <= 1'b1;
            issue_entry_q  <= '0;
            issue_layer_q  <= '0;
            issue_pos_q    <= '0;
            issue_iter_q   <= 3'd1;
          end
        end
        ST_ITER: begin
          if (decide) begin
            if (decide_converged) begin
              state_q            <= ST_DRAIN;
              issue_active_q     <= 1'b0;
              stop_writes_q      <= 1'b1;
              result_converged_q <= 1'b1;
              result_iters_q     <= ctl_q[LAST_STAGE].iter;
            end else if (ctl_q[LAST_STAGE].iter == max_iters_q) begin
              state_q        <= ST_DRAIN;
              result_iters_q <= max_iters_q;
            end
          end
        end
        ST_DRAIN: begin
          if (!pipe_busy) begin
            state_q    <= ST_OUTPUT;
            out_beat_q <= 8'd0;
          end
        end
        ST_OUTPUT: begin
          if (out_beat_q == out_beats && out_credit_q == 4'd0) begin
            state_q <= ST_IDLE;
            done_q  <= 1'b1;
          end
        end
        ST_ABORT: begin
          if (!pipe_busy) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
      if (sched_ldpc_abort && state_q != ST_IDLE) begin
        state_q        <= ST_ABORT;
        loading_q      <= 1'b0;
        issue_active_q <= 1'b0;
        stop_writes_q  <= 1'b1;
      end
    end
  end

  // Syndrome and hard-decision change of the iteration in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      syn_fail_run_q  <= 1'b0;
      syn_fail_iter_q <= 1'b0;
      changed_run_q   <= 1'b0;
    end else begin
      if (ctl_valid_q[5] && !ctl_q[5].out && ctl_q[5].last) begin
        if (ctl_q[5].iter_last) begin
          syn_fail_iter_q <= syn_fail_run_q || layer_fail;
          syn_fail_run_q  <= 1'b0;
        end else begin
          syn_fail_run_q <= syn_fail_run_q || layer_fail;
        end
      end
      if (ctl_valid_q[LAST_STAGE] && !ctl_q[LAST_STAGE].out) begin
        changed_run_q <= ctl_q[LAST_STAGE].iter_last ? 1'b0 : (changed_run_q || (|hd_changed));
      end
      if (state_q == ST_LOAD) begin
        syn_fail_run_q <= 1'b0;
        changed_run_q  <= 1'b0;
      end
    end
  end

  // Output credits: beats issued and not yet taken from the output buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_credit_q <= 4'd0;
    end else if (state_q == ST_ABORT) begin
      out_credit_q <= 4'd0;
    end else begin
      out_credit_q <= out_credit_q + 4'(out_issue_now) - 4'(out_pop);
    end
  end

  // Round outputs
  assign ldpc_sched_busy      = state_q != ST_IDLE;
  assign ldpc_sched_done      = done_q;
  assign ldpc_sched_converged = result_converged_q;
  assign ldpc_sched_iters     = result_iters_q;
  assign ldpc_ilv_load_req    = loading_q;
  assign load_write           = loading_q && ilv_ldpc_load_valid;
  assign out_hd_mode          = result_converged_q;
  assign out_flush            = state_q == ST_ABORT;

  // Stage controls. The posterior and sign RAMs register their addresses, so
  // each of their addresses is taken from the stage before its access.
  always_comb begin
    for (int slot = 0; slot < int'(DEC_CPC); slot++) begin
      rotate_amount[slot] = ctl_q[1].rot[slot];
      channel_read_addr[slot] = WORD_W'(ctl_q[1].col[slot] / 8'(DEC_CPC));
      old_msg_zero[slot] = ctl_q[2].iter == 3'd1 || !ctl_q[2].slot_valid[slot];
      old_msg_index[slot] = ctl_q[2].base_index + IDX_W'(slot);
      out_zero_s3[slot] = !ctl_q[3].slot_valid[slot];
      slot_valid_s4[slot] = ctl_q[4].slot_valid[slot];
      slot_valid_s5[slot] = ctl_q[5].slot_valid[slot];
      slot_index_s5[slot] = ctl_q[5].base_index + IDX_W'(slot);
      new_msg_valid[slot] = ctl_q[LAST_STAGE-1].slot_valid[slot];
      new_msg_index[slot] = ctl_q[LAST_STAGE-1].base_index + IDX_W'(slot);
      post_write_en[slot]     = (ctl_valid_q[LAST_STAGE] && !ctl_q[LAST_STAGE].out &&
                                 ctl_q[LAST_STAGE].slot_valid[slot] && !stop_writes_q);
      post_write_addr_early[slot] = WORD_W'(ctl_q[LAST_STAGE-1].col[slot] / 8'(DEC_CPC));
    end
  end

  assign rotate_valid          = ctl_valid_q[1];
  assign sign_read_en          = ctl_valid_q[1] && !ctl_q[1].out;
  assign sign_read_addr_early  = fetch_q.entry;
  assign row_old_load          = ctl_valid_q[1] && !ctl_q[1].out && ctl_q[1].first;
  assign channel_read_en       = ctl_valid_q[1] && ctl_q[1].out;
  assign old_msg_en            = ctl_valid_q[2] && !ctl_q[2].out;
  assign update_en_s3          = ctl_valid_q[3] && !ctl_q[3].out;
  assign out_en_s3             = ctl_valid_q[3] && ctl_q[3].out;
  assign out_beat_s3           = ctl_q[3].beat;
  assign update_en_s4          = ctl_valid_q[4] && !ctl_q[4].out;
  assign layer_first_s4        = ctl_q[4].first;
  assign layer_last_s4         = ctl_q[4].last;
  assign qbuf_write_addr       = ctl_q[4].qslot;
  assign update_en_s5          = ctl_valid_q[5] && !ctl_q[5].out;
  assign layer_first_s5        = ctl_q[5].first;
  assign layer_last_s5         = ctl_q[5].last;
  assign minima_write_en       = ctl_valid_q[6] && !ctl_q[6].out && ctl_q[6].last;
  assign minima_write_addr     = ctl_q[6].layer;
  assign qbuf_read_en          = ctl_valid_q[LAST_STAGE-3] && !ctl_q[LAST_STAGE-3].out;
  assign qbuf_read_addr        = ctl_q[LAST_STAGE-3].qslot;
  assign qbuf_data_en          = ctl_valid_q[LAST_STAGE-2] && !ctl_q[LAST_STAGE-2].out;
  assign new_msg_en            = ctl_valid_q[LAST_STAGE-1] && !ctl_q[LAST_STAGE-1].out;
  assign sign_write_en         = ctl_valid_q[LAST_STAGE] && !ctl_q[LAST_STAGE].out;
  assign sign_write_addr_early = ctl_q[LAST_STAGE-1].entry;

endmodule
