// Max-log-MAP detector core.
// The bank fills one of two segment buffers (blocks -1 to 8 of a 256-bit
// segment) while the core works on the other, and a segment may start before
// its buffer is full. The forward, backward warm-up and backward recursions
// run side by side in periods of 32 cycles, on blocks n-1, n and n-2 in period
// n, and period 9 of a segment overlaps period 0 of the next. The backward
// LLRs are packed into whole-block words of one of two output buffers, which
// the bank reads in stream order.
module kr_det_core
  import kr_pkg::*;
#(
    parameter  int unsigned LLR_W       = 6,
    localparam int unsigned BLOCK_WORDS = 4,
    localparam int unsigned BLOCK_BITS  = BLOCK_WORDS * LANES,
    localparam int unsigned SAMPLE_W    = EQ_W + 1 + LLR_W,
    localparam int unsigned ENTRY_W     = LLR_W + 1
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic [BLOCK_WORDS-1:0]                             bank_core_write_en,
    input  logic                                               bank_core_write_slot,
    input  logic [BLOCK_WORDS-1:0][         3:0]               bank_core_write_block,
    input  logic                                               bank_core_write_close,
    input  logic                                               bank_core_write_first,
    input  logic                                               bank_core_write_last,
    input  logic [TARGET_TAPS-1:0][TARGET_W-1:0]               bank_core_write_target,
    input  logic [            7:0]                             bank_core_write_scale,
    input  logic [BLOCK_WORDS-1:0][   LANES-1:0][SAMPLE_W-1:0] bank_core_write_data,
    output logic [            1:0]                             core_bank_writable,
    input  logic                                               bank_core_read_en,
    input  logic                                               bank_core_read_slot,
    input  logic [            2:0]                             bank_core_read_block,
    input  logic                                               bank_core_release,
    output logic [ BLOCK_BITS-1:0][ ENTRY_W-1:0]               core_bank_read_data,
    output logic [            1:0][         3:0]               core_bank_blocks_done
);

  // Geometry
  localparam int unsigned STATES = 16;
  localparam int unsigned BRANCHES = 32;
  localparam int unsigned BM_W = 10;
  localparam int unsigned METRIC_W = 12;
  localparam int unsigned STEP_W = 5;
  localparam int unsigned PERIOD_W = 4;
  localparam int unsigned POS_W = 10;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned SEGMENT_BITS = 256;
  localparam int unsigned RECORD_SEGMENTS = (RECORD_BITS + SEGMENT_BITS - 1) / SEGMENT_BITS;
  localparam int unsigned LAST_SEGMENT_BITS = RECORD_BITS - (RECORD_SEGMENTS - 1) * SEGMENT_BITS;
  localparam logic [PERIOD_W-1:0] LAST_PERIOD = 4'd8;
  localparam logic [PERIOD_W-1:0] TAIL_BLOCK = 4'd7;
  localparam int unsigned BLOCK_COUNT_W = 4;
  localparam logic [BLOCK_COUNT_W-1:0] ALL_BLOCKS = 4'd10;
  localparam int unsigned BUFFER_BANKS = 3;
  localparam int unsigned BUFFER_DEPTH = 8;
  localparam int unsigned BUFFER_ADDR_W = 3;
  localparam int unsigned ALPHA_DEPTH = 64;
  localparam int unsigned ALPHA_ADDR_W = 6;
  localparam int unsigned OUT_DEPTH = 16;

  // Pipeline stages counted from the buffer read
  localparam int unsigned STAGE_SAMPLE = 2;
  localparam int unsigned STAGE_ACS = 6;
  localparam int unsigned STAGE_OUT = 12;

  typedef logic signed [POS_W-1:0] position_t;

  typedef struct packed {
    logic [LLR_W-1:0] apriori;
    logic             erasure;
    logic [EQ_W-1:0]  value;
  } sample_t;

  typedef struct packed {
    logic                                 first;
    logic                                 last;
    logic [TARGET_TAPS-1:0][TARGET_W-1:0] target;
    logic [7:0]                           scale;
  } segment_info_t;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_FILLING,
    SLOT_CLOSED
  } slot_state_e;

  typedef struct packed {
    logic       valid;
    logic       init;
    logic       slot;
    logic       masked;
    logic       emit;
    logic [7:0] scale;
    position_t  position;
  } step_t;

  typedef logic [STATES-1:0][METRIC_W-1:0] metrics_t;
  typedef logic [BRANCHES-1:0][BM_W-1:0] branch_metrics_t;

  // Buffer bank and row of a block, blocks counted from -1 as 0
  function automatic logic [1:0] buffer_bank(input logic [3:0] block_index);
    case (block_index)
      4'd0, 4'd3, 4'd6, 4'd9: return 2'd0;
      4'd1, 4'd4, 4'd7: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  function automatic logic [1:0] buffer_row(input logic [3:0] block_index);
    case (block_index)
      4'd0, 4'd1, 4'd2: return 2'd0;
      4'd3, 4'd4, 4'd5: return 2'd1;
      4'd6, 4'd7, 4'd8: return 2'd2;
      default: return 2'd3;
    endcase
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // The offset inside the block does not matter here
  function automatic logic [3:0] block_of(input position_t position);
    logic signed [POS_W-6:0] block;
    block = position[POS_W-1:5];
    return 4'(block + (POS_W - 5)'(1));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Blocks that a period reads, counted from block -1: the forward recursion
  // reads block n-1 and the warm-up block n in period n
  function automatic logic [BLOCK_COUNT_W-1:0] blocks_needed(input logic [PERIOD_W-1:0] period);
    return (period == '0) ? BLOCK_COUNT_W'(1) : BLOCK_COUNT_W'(period) + BLOCK_COUNT_W'(2);
  endfunction

  // Slot bookkeeping
  slot_state_e   [         1:0]                    slot_state_q;
  logic          [         1:0]                    slot_busy_q;
  logic          [         1:0][BLOCK_COUNT_W-1:0] slot_blocks_q;
  segment_info_t [         1:0]                    slot_info_q;
  logic          [         1:0]                    out_busy_q;
  logic          [         1:0][              3:0] blocks_done_q;

  // Period sequencer
  logic                                            seg_active_q;
  logic                                            seg_hold_q;
  logic          [PERIOD_W-1:0]                    seg_period_q;
  logic                                            seg_slot_q;
  logic                                            tail_active_q;
  logic                                            tail_slot_q;
  logic                                            next_slot_q;
  logic          [  STEP_W-1:0]                    step_q;
  logic                                            seg_run;
  logic                                            running;
  logic                                            period_end;
  logic                                            seg_continue;
  logic          [PERIOD_W-1:0]                    next_period;
  logic                                            next_period_ok;
  logic                                            start_ok;
  logic                                            seg_begin;
  logic                                            tail_end;

  // A segment starts once its block -1 is in and runs ahead of its input.
  // A period whose blocks are not all in yet is held at its boundary, which
  // leaves the recursions and their pipelines idle but intact.
  assign seg_run = seg_active_q && !seg_hold_q;
  assign running = seg_run || tail_active_q;
  assign period_end = !running || (step_q == '1);
  assign seg_continue = seg_active_q && (seg_hold_q || (seg_period_q != LAST_PERIOD));
  assign next_period = seg_hold_q ? seg_period_q : seg_period_q + 1'b1;
  assign next_period_ok = slot_blocks_q[seg_slot_q] >= blocks_needed(next_period);
  assign start_ok = (slot_blocks_q[next_slot_q] != '0) && !slot_busy_q[next_slot_q] &&
      !out_busy_q[next_slot_q];
  assign seg_begin = period_end && !seg_continue && start_ok;
  assign tail_end = period_end && tail_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (running) begin
      step_q <= step_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_active_q  <= 1'b0;
      seg_hold_q    <= 1'b0;
      seg_period_q  <= '0;
      seg_slot_q    <= 1'b0;
      tail_active_q <= 1'b0;
      tail_slot_q   <= 1'b0;
      next_slot_q   <= 1'b0;
    end else if (period_end) begin
      tail_active_q <= seg_run && (seg_period_q == LAST_PERIOD);
      tail_slot_q   <= seg_slot_q;
      if (seg_continue) begin
        seg_period_q <= next_period;
        seg_hold_q   <= !next_period_ok;
      end else if (start_ok) begin
        seg_active_q <= 1'b1;
        seg_hold_q   <= 1'b0;
        seg_period_q <= '0;
        seg_slot_q   <= next_slot_q;
        next_slot_q  <= !next_slot_q;
      end else begin
        seg_active_q <= 1'b0;
      end
    end
  end

  // Input slot states, block counts and segment information. The bank writes
  // a slot's words in order from block -1, so a block is in with its last
  // word. A first segment has no block -1, so it counts as in with the first
  // write. A closed slot counts every block, including those past the end of
  // a record.
  logic write_any;

  assign write_any = |bank_core_write_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state_q  <= {SLOT_FREE, SLOT_FREE};
      slot_busy_q   <= '0;
      slot_blocks_q <= '0;
      slot_info_q   <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (write_any && (bank_core_write_slot == k[0])) begin
          if (slot_state_q[k] == SLOT_FREE) begin
            slot_info_q[k] <= '{
                first: bank_core_write_first,
                last: bank_core_write_last,
                target: bank_core_write_target,
                scale: bank_core_write_scale
            };
          end
          slot_state_q[k] <= bank_core_write_close ? SLOT_CLOSED : SLOT_FILLING;
          if (bank_core_write_close) begin
            slot_blocks_q[k] <= ALL_BLOCKS;
          end else if (bank_core_write_en[BLOCK_WORDS-1]) begin
            slot_blocks_q[k] <= BLOCK_COUNT_W'(bank_core_write_block[BLOCK_WORDS-1]) + 1'b1;
          end else if ((slot_state_q[k] == SLOT_FREE) && bank_core_write_first) begin
            slot_blocks_q[k] <= BLOCK_COUNT_W'(1);
          end
        end else if (tail_end && (tail_slot_q == k[0])) begin
          slot_state_q[k]  <= SLOT_FREE;
          slot_blocks_q[k] <= '0;
        end
        if (seg_begin && (next_slot_q == k[0])) begin
          slot_busy_q[k] <= 1'b1;
        end else if (tail_end && (tail_slot_q == k[0])) begin
          slot_busy_q[k] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      core_bank_writable[k] = (slot_state_q[k] != SLOT_CLOSED);
    end
  end

  // Step controls at the buffer read
  step_t forward_step;
  step_t warmup_step;
  step_t backward_step;

  function automatic step_t make_step(input logic valid, input logic slot,
                                      input position_t position, input logic first,
                                      input logic last, input logic [7:0] scale);
    step_t step;
    logic  outside;
    outside = last && (position >= position_t'(LAST_SEGMENT_BITS));
    step.valid = valid;
    step.init = 1'b0;
    step.slot = slot;
    step.masked = outside || (first && (position < 0));
    step.emit = !outside;
    step.scale = scale;
    step.position = position;
    return step;
  endfunction

  always_comb begin
    logic                backward_tail;
    logic                backward_slot;
    logic [PERIOD_W-1:0] backward_block;

    forward_step = make_step(
      seg_run,
      seg_slot_q,
      position_t'({seg_period_q, step_q}) - position_t'(32),
      slot_info_q[seg_slot_q].first,
      slot_info_q[seg_slot_q].last,
      slot_info_q[seg_slot_q].scale
    );
    forward_step.init = (step_q == '0);

    warmup_step = make_step(
      seg_run && (seg_period_q != '0),
      seg_slot_q,
      position_t'({
        seg_period_q, ~step_q
      }),
      slot_info_q[seg_slot_q].first,
      slot_info_q[seg_slot_q].last,
      slot_info_q[seg_slot_q].scale
    );
    warmup_step.init = (step_q == '0);

    backward_tail = tail_active_q;
    backward_slot = backward_tail ? tail_slot_q : seg_slot_q;
    backward_block = backward_tail ? TAIL_BLOCK : seg_period_q - PERIOD_W'(2);
    backward_step = make_step(
      backward_tail || (seg_run && (seg_period_q >= PERIOD_W'(2))),
      backward_slot,
      position_t'({
        backward_block, ~step_q
      }),
      slot_info_q[backward_slot].first,
      slot_info_q[backward_slot].last,
      slot_info_q[backward_slot].scale
    );
    backward_step.init = (step_q == '0);
  end

  // Control pipelines. Every stage carries the whole step, and synthesis
  // trims the fields that no later stage reads.
  // verilator lint_off UNUSEDSIGNAL
  step_t [STAGE_ACS:1] forward_pipe_q;
  step_t [STAGE_ACS:1] warmup_pipe_q;
  step_t [STAGE_OUT:1] backward_pipe_q;
  // verilator lint_on UNUSEDSIGNAL

  // The forward recursion restarts from zero at position -32. We work the flag
  // out here and carry it beside the pipeline, and the recursion clears its
  // metrics one cycle ahead of the restart, which keeps both the compare and a
  // select out of the add-compare-select loop. Nothing reads the forward
  // metrics that the clear overwrites.
  logic                forward_restart;
  logic  [STAGE_ACS:1] forward_restart_q;

  assign forward_restart = forward_step.valid && forward_step.init &&
      (forward_step.position == -position_t'(32));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_pipe_q    <= '0;
      warmup_pipe_q     <= '0;
      backward_pipe_q   <= '0;
      forward_restart_q <= '0;
    end else begin
      forward_pipe_q    <= {forward_pipe_q[STAGE_ACS-1:1], forward_step};
      warmup_pipe_q     <= {warmup_pipe_q[STAGE_ACS-1:1], warmup_step};
      backward_pipe_q   <= {backward_pipe_q[STAGE_OUT-1:1], backward_step};
      forward_restart_q <= {forward_restart_q[STAGE_ACS-1:1], forward_restart};
    end
  end

  // Segment buffers, three banks so that the three recursions never meet.
  // Each bank is split into one RAM per word of a block, so that the bank can
  // write up to four consecutive words of a segment in one cycle.
  localparam int unsigned RECURSIONS = 3;

  step_t [  RECURSIONS-1:0]                                             read_step;
  step_t [  RECURSIONS-1:0]                                             sample_step;
  logic  [BUFFER_BANKS-1:0]                                             buffer_read_en;
  logic  [BUFFER_BANKS-1:0][BUFFER_ADDR_W-1:0]                          buffer_read_addr;
  logic  [BUFFER_BANKS-1:0][  BLOCK_WORDS-1:0][LANES-1:0][SAMPLE_W-1:0] buffer_read_data;
  logic  [  RECURSIONS-1:0][              1:0]                          read_bank_q;

  assign read_step   = {backward_step, warmup_step, forward_step};
  assign sample_step = {backward_pipe_q[1], warmup_pipe_q[1], forward_pipe_q[1]};

  always_comb begin
    buffer_read_en   = '0;
    buffer_read_addr = '0;
    for (int r = 0; r < RECURSIONS; r++) begin
      logic [3:0] block_index;
      block_index = block_of(read_step[r].position);
      if (read_step[r].valid) begin
        buffer_read_en[buffer_bank(block_index)]   = 1'b1;
        buffer_read_addr[buffer_bank(block_index)] = {read_step[r].slot, buffer_row(block_index)};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank_q <= '0;
    end else begin
      for (int r = 0; r < RECURSIONS; r++) begin
        read_bank_q[r] <= buffer_bank(block_of(read_step[r].position));
      end
    end
  end

  for (genvar k = 0; k < BUFFER_BANKS; k++) begin : g_buffer
    for (genvar w = 0; w < BLOCK_WORDS; w++) begin : g_word
      logic write_here;
      assign write_here = bank_core_write_en[w] && (buffer_bank(
          bank_core_write_block[w]
      ) == k[1:0]);

      kr_ram_1r1w #(
          .WIDTH(LANES * SAMPLE_W),
          .DEPTH(BUFFER_DEPTH)
      ) u_buffer (
          .clk       (clk),
          .write_en  (write_here),
          .write_addr({bank_core_write_slot, buffer_row(bank_core_write_block[w])}),
          .write_data(bank_core_write_data[w]),
          .read_en   (buffer_read_en[k]),
          .read_addr (buffer_read_addr[k]),
          .read_data (buffer_read_data[k][w])
      );
    end
  end

  // Samples, masked outside the sector
  localparam logic signed [LLR_W-1:0] APRIORI_MIN = {1'b1, {(LLR_W - 1) {1'b0}}};

  logic    [RECURSIONS-1:0][ EQ_W-1:0] sample_value_q;
  logic    [RECURSIONS-1:0]            sample_erased_q;
  logic    [RECURSIONS-1:0][LLR_W-1:0] sample_apriori_q;

  sample_t [RECURSIONS-1:0]            sample_read;

  always_comb begin
    for (int r = 0; r < RECURSIONS; r++) begin
      sample_read[r] = buffer_read_data[bank_index(read_bank_q[r])][sample_step[r].position[4:3]][
          sample_step[r].position[LANE_W-1:0]];
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < RECURSIONS; r++) begin
      if (sample_step[r].valid) begin
        if (sample_step[r].masked) begin
          sample_value_q[r]   <= '0;
          sample_erased_q[r]  <= 1'b1;
          sample_apriori_q[r] <= '0;
        end else begin
          sample_value_q[r] <= sample_read[r].value;
          sample_erased_q[r] <= sample_read[r].erasure;
          sample_apriori_q[r] <= (sample_read[r].apriori == APRIORI_MIN) ? APRIORI_MIN + 1'b1 :
              sample_read[r].apriori;
        end
      end
    end
  end

  // Branch metrics
  step_t           [RECURSIONS-1:0]            table_step;
  step_t           [RECURSIONS-1:0]            metric_step;
  branch_metrics_t [RECURSIONS-1:0]            branch_metric;
  // Only the backward recursion reads its a-priori value, for the extrinsic
  // verilator lint_off UNUSEDSIGNAL
  logic            [RECURSIONS-1:0][LLR_W-1:0] branch_apriori;
  // verilator lint_on UNUSEDSIGNAL

  assign table_step = sample_step;
  assign metric_step = {
    backward_pipe_q[STAGE_SAMPLE], warmup_pipe_q[STAGE_SAMPLE], forward_pipe_q[STAGE_SAMPLE]
  };

  // Targets of the steps, selected by slot as a step enters the pipeline, so
  // that the ideal-sample adders start from a register. A slot's target is
  // written only while the slot is free, never next to a step of that slot.
  logic [RECURSIONS-1:0][TARGET_TAPS-1:0][TARGET_W-1:0] table_target_q;

  always_ff @(posedge clk) begin
    table_target_q <= {
      slot_info_q[backward_step.slot].target,
      slot_info_q[warmup_step.slot].target,
      slot_info_q[forward_step.slot].target
    };
  end

  for (genvar r = 0; r < RECURSIONS; r++) begin : g_metric
    kr_det_bm #(
        .LLR_W(LLR_W)
    ) u_bm (
        .clk           (clk),
        .rst_n         (rst_n),
        .table_load    (table_step[r].valid && table_step[r].init),
        .table_target  (table_target_q[r]),
        .sample_valid  (metric_step[r].valid),
        .sample_value  (sample_value_q[r]),
        .sample_erased (sample_erased_q[r]),
        .sample_apriori(sample_apriori_q[r]),
        .sample_scale  (metric_step[r].scale),
        .metric_q      (branch_metric[r]),
        .apriori_q     (branch_apriori[r])
    );
  end

  // Recursions. Each one is read either through its held metrics or
  // through the vector its step starts from, never both.
  // verilator lint_off UNUSEDSIGNAL
  step_t    forward_acs;
  step_t    warmup_acs;
  step_t    backward_acs;
  metrics_t forward_start;
  metrics_t forward_metric;
  metrics_t warmup_start;
  metrics_t warmup_metric;
  metrics_t backward_start;
  metrics_t backward_metric;
  // verilator lint_on UNUSEDSIGNAL

  assign forward_acs  = forward_pipe_q[STAGE_ACS];
  assign warmup_acs   = warmup_pipe_q[STAGE_ACS];
  assign backward_acs = backward_pipe_q[STAGE_ACS];

  kr_det_acs #(
      .LLR_W   (LLR_W),
      .BACKWARD(1'b0)
  ) u_forward (
      .clk           (clk),
      .rst_n         (rst_n),
      .step_valid    (forward_acs.valid),
      .step_init_zero(1'b0),
      .step_init_load(1'b0),
      .step_clear    (forward_restart_q[STAGE_ACS-1]),
      .load_metric   ('0),
      .branch_metric (branch_metric[0]),
      .start_metric  (forward_start),
      .metric_q      (forward_metric)
  );

  kr_det_acs #(
      .LLR_W   (LLR_W),
      .BACKWARD(1'b1)
  ) u_warmup (
      .clk           (clk),
      .rst_n         (rst_n),
      .step_valid    (warmup_acs.valid),
      .step_init_zero(warmup_acs.init),
      .step_init_load(1'b0),
      .step_clear    (1'b0),
      .load_metric   ('0),
      .branch_metric (branch_metric[1]),
      .start_metric  (warmup_start),
      .metric_q      (warmup_metric)
  );

  // The backward recursion continues from the warm-up metrics of the period
  // before, which the warm-up recursion still holds in this cycle.
  kr_det_acs #(
      .LLR_W   (LLR_W),
      .BACKWARD(1'b1)
  ) u_backward (
      .clk           (clk),
      .rst_n         (rst_n),
      .step_valid    (backward_acs.valid),
      .step_init_zero(1'b0),
      .step_init_load(backward_acs.init),
      .step_clear    (1'b0),
      .load_metric   (warmup_metric),
      .branch_metric (branch_metric[2]),
      .start_metric  (backward_start),
      .metric_q      (backward_metric)
  );

  // Forward metrics of two blocks; each entry holds the metrics before its step
  // The backward recursion reads in its ACS cycle, one cycle after the forward
  // recursion may have written the same entry, so it never sees an old value.
  // Entries are stored relative to their state 0, which keeps the subtract off
  // the read side, where the RAM's output leaves the LLR stage little time.
  metrics_t alpha_write_data;
  metrics_t alpha_read_data;

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      alpha_write_data[s] = forward_start[s] - forward_start[0];
    end
  end

  kr_ram_1r1w #(
      .WIDTH(STATES * METRIC_W),
      .DEPTH(ALPHA_DEPTH)
  ) u_alpha (
      .clk       (clk),
      .write_en  (forward_acs.valid && (forward_acs.position >= 0)),
      .write_addr(forward_acs.position[ALPHA_ADDR_W-1:0]),
      .write_data(alpha_write_data),
      .read_en   (backward_acs.valid),
      .read_addr (backward_acs.position[ALPHA_ADDR_W-1:0]),
      .read_data (alpha_read_data)
  );

  // LLRs
  logic signed [LLR_W-1:0] llr;
  logic                    hard;

  kr_det_llr #(
      .LLR_W(LLR_W)
  ) u_llr (
      .clk           (clk),
      .rst_n         (rst_n),
      .step_valid    (backward_acs.valid),
      .alpha_relative(alpha_read_data),
      .beta          (backward_start),
      .branch_metric (branch_metric[2]),
      .apriori       (branch_apriori[2]),
      .llr_q         (llr),
      .hard_q        (hard)
  );

  // Output words of one block, filled from lane 31 down to lane 0
  // verilator lint_off UNUSEDSIGNAL
  step_t                               out_step;
  // verilator lint_on UNUSEDSIGNAL
  logic  [BLOCK_BITS-2:0][ENTRY_W-1:0] word_q;
  logic  [BLOCK_BITS-1:0][ENTRY_W-1:0] word_full;
  logic                                word_write;
  logic                                block_done;

  assign out_step   = backward_pipe_q[STAGE_OUT];
  assign word_full  = {word_q, {hard, llr}};
  assign block_done = out_step.valid && (out_step.position[4:0] == '0);
  assign word_write = block_done && out_step.emit;

  always_ff @(posedge clk) begin
    if (out_step.valid) begin
      word_q <= word_full[BLOCK_BITS-2:0];
    end
  end

  kr_ram_1r1w #(
      .WIDTH(BLOCK_BITS * ENTRY_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .write_en  (word_write),
      .write_addr({out_step.slot, out_step.position[7:5]}),
      .write_data(word_full),
      .read_en   (bank_core_read_en),
      .read_addr ({bank_core_read_slot, bank_core_read_block}),
      .read_data (core_bank_read_data)
  );

  // Output slot states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_busy_q    <= '0;
      blocks_done_q <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        if (seg_begin && (next_slot_q == k[0])) begin
          out_busy_q[k]    <= 1'b1;
          blocks_done_q[k] <= '0;
        end else begin
          if (bank_core_read_en && bank_core_release && (bank_core_read_slot == k[0])) begin
            out_busy_q[k] <= 1'b0;
          end
          if (block_done && (out_step.slot == k[0])) begin
            blocks_done_q[k] <= blocks_done_q[k] + 1'b1;
          end
        end
      end
    end
  end

  // A drained slot shows no finished blocks, so the bank never reads it again
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      core_bank_blocks_done[k] = out_busy_q[k] ? blocks_done_q[k] : '0;
    end
  end

  // A bank number read from a register is taken as 0 past the last bank, so
  // that no read can leave the array
  function automatic logic [1:0] bank_index(input logic [1:0] bank);
    return (32'(bank) < BUFFER_BANKS) ? bank : '0;
  endfunction

endmodule
