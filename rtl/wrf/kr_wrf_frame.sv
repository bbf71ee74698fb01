// Sector sequencing from write start to done, and ownership of the transpose stage.
// A start loads the staged group 0 of the oldest codeword into the emit register, and the
// sector fields then follow a field counter, one 8-bit group per cycle. While a codeword is
// sent the staging array fetches its next group. Otherwise it prefetches group 0 of the
// oldest ready codeword, which is what lets the first data bits leave 32 cycles after start.
module kr_wrf_frame
  import kr_pkg::*;
  import kr_code_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    // oldest unstarted codeword
    input  logic             head_buf,
    input  logic             head_ready,
    output logic             cw_ready,
    // sequencer
    input  logic             start,
    input  logic             write_gate,
    output logic             start_take,
    output logic             done,
    output logic             done_short,
    output logic             busy,
    output logic             send_buf,
    // transpose stage
    output logic             media_buf,
    output logic             media_fill_start,
    output logic [      2:0] media_fill_group,
    output logic             media_fill_abort,
    input  logic             media_fill_done,
    output logic             emit_load,
    output logic             emit_shift,
    input  logic [LANES-1:0] emit_bits,
    // sector bits towards precompensation
    output logic [LANES-1:0] word,
    output logic             word_valid,
    output logic             cut
);

  localparam int unsigned PREAMBLE_CYCLES = PREAMBLE_BITS / LANES;
  localparam int unsigned MARK_CYCLES = MARK_BITS / LANES;
  localparam int unsigned BLOCK0_CYCLES = BLOCK0_BITS / LANES;
  localparam int unsigned BLOCK1_CYCLES = BLOCK1_BITS / LANES;
  localparam int unsigned POSTAMBLE_CYCLES = POSTAMBLE_BITS / LANES;
  localparam int unsigned GROUP_CYCLES = ILV_GROUP_ROWS * MEDIA_CIRCS / LANES;
  localparam int unsigned GROUPS = ILV_ROWS / ILV_GROUP_ROWS;
  localparam int unsigned COUNT_W = $clog2(BLOCK1_CYCLES);
  localparam int unsigned POS_W = $clog2(GROUP_CYCLES);
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  // A fall first seen at edge F clears the port from edge F+6, the same latency as a start
  localparam int unsigned CUT_STAGES = WRITE_LATENCY - 1;

  typedef enum logic [2:0] {
    FIELD_PREAMBLE,
    FIELD_MARK1,
    FIELD_BLOCK0,
    FIELD_MARK2,
    FIELD_BLOCK1,
    FIELD_POSTAMBLE
  } field_e;

  typedef enum logic [1:0] {
    STAGE_EMPTY,
    STAGE_FILL,
    STAGE_FULL
  } stage_e;

  function automatic logic [LANES-1:0] preamble_word();
    logic [LANES-1:0] value;
    for (int i = 0; i < int'(LANES); i++) value[i] = PREAMBLE_PATTERN[i%4];
    return value;
  endfunction

  // Marks go out bit 23 first
  function automatic logic [LANES-1:0] mark_word(input logic [MARK_BITS-1:0] mark,
                                                 input logic [1:0] chunk);
    logic [  LANES-1:0] value;
    logic [4*LANES-1:0] padded;
    padded = {mark, LANES'(0)};
    for (int i = 0; i < int'(LANES); i++) value[i] = padded[4*LANES-1-LANES*chunk-i];
    return value;
  endfunction

  logic gate_q;
  logic busy_q;
  logic active_q;
  field_e field_q;
  logic [COUNT_W-1:0] count_q;
  logic [POS_W-1:0] pos_q;
  logic [GROUP_W-1:0] group_q;
  logic short_seen_q;
  logic [CUT_STAGES-1:0] short_q;
  logic [WRITE_LATENCY-3:0] last_q;
  logic done_q;
  logic done_short_q;
  logic send_buf_q;

  stage_e stage_q;
  logic stage_buf_q;
  logic [GROUP_W-1:0] stage_group_q;
  logic stage_send_q;

  logic field_end;
  logic data_cycle;
  logic group_end;
  logic last_cycle;
  logic in_window;
  logic short_event;
  logic [LANES-1:0] word_d;

  // Gate and start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) gate_q <= 1'b0;
    else gate_q <= write_gate;
  end

  assign cw_ready = head_ready && (stage_q == STAGE_FULL) && !stage_send_q &&
                    (stage_buf_q == head_buf) && (stage_group_q == '0);
  assign start_take = start && cw_ready && !busy_q;

  // Field counter
  always_comb begin
    unique case (field_q)
      FIELD_PREAMBLE: field_end = (count_q == COUNT_W'(PREAMBLE_CYCLES - 1));
      FIELD_MARK1, FIELD_MARK2: field_end = (count_q == COUNT_W'(MARK_CYCLES - 1));
      FIELD_BLOCK0: field_end = (count_q == COUNT_W'(BLOCK0_CYCLES - 1));
      FIELD_BLOCK1: field_end = (count_q == COUNT_W'(BLOCK1_CYCLES - 1));
      default: field_end = (count_q == COUNT_W'(POSTAMBLE_CYCLES - 1));
    endcase
  end

  assign data_cycle = active_q && (field_q == FIELD_BLOCK0 || field_q == FIELD_BLOCK1);
  assign group_end = data_cycle && (pos_q == POS_W'(GROUP_CYCLES - 1));
  assign last_cycle = active_q && (field_q == FIELD_POSTAMBLE) && field_end;

  // A fall seen up to two cycles before the last one still cuts the sector
  assign in_window = !(field_q == FIELD_POSTAMBLE && count_q >= COUNT_W'(POSTAMBLE_CYCLES - 2));
  assign short_event = !gate_q && (start_take || (active_q && in_window && !short_seen_q));
  assign cut = short_q[CUT_STAGES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      field_q      <= FIELD_PREAMBLE;
      count_q      <= '0;
      pos_q        <= '0;
      group_q      <= '0;
      short_seen_q <= 1'b0;
      short_q      <= '0;
      last_q       <= '0;
      done_q       <= 1'b0;
      done_short_q <= 1'b0;
      busy_q       <= 1'b0;
      send_buf_q   <= 1'b0;
    end else begin
      short_q      <= {short_q[CUT_STAGES-2:0], short_event};
      short_seen_q <= start_take ? short_event : (short_seen_q || short_event);
      done_q       <= cut || last_q[WRITE_LATENCY-3];
      done_short_q <= cut;
      last_q       <= cut ? '0 : {last_q[WRITE_LATENCY-4:0], last_cycle};

      if (done_q) busy_q <= 1'b0;
      else if (start_take) busy_q <= 1'b1;

      if (start_take) begin
        active_q   <= 1'b1;
        field_q    <= FIELD_PREAMBLE;
        count_q    <= '0;
        pos_q      <= '0;
        group_q    <= '0;
        send_buf_q <= head_buf;
      end else if (cut || last_cycle) begin
        active_q <= 1'b0;
      end else if (active_q) begin
        if (field_end) begin
          count_q <= '0;
          field_q <= field_e'(field_q + 1'b1);
        end else begin
          count_q <= count_q + 1'b1;
        end
        if (data_cycle) begin
          if (group_end) begin
            pos_q   <= '0;
            group_q <= group_q + 1'b1;
          end else begin
            pos_q <= pos_q + 1'b1;
          end
        end
      end
    end
  end

  assign done = done_q;
  assign done_short = done_short_q;
  assign busy = busy_q;
  assign send_buf = send_buf_q;

  // Sector bits
  always_comb begin
    unique case (field_q)
      FIELD_MARK1: word_d = mark_word(SYNC_MARK1, count_q[1:0]);
      FIELD_MARK2: word_d = mark_word(SYNC_MARK2, count_q[1:0]);
      FIELD_BLOCK0, FIELD_BLOCK1: word_d = emit_bits;
      default: word_d = preamble_word();
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word       <= '0;
      word_valid <= 1'b0;
    end else begin
      word       <= (active_q && !cut) ? word_d : '0;
      word_valid <= active_q && !cut;
    end
  end

  // Emit register steps on data cycles and reloads at each group boundary
  assign emit_load  = start_take || (group_end && group_q != GROUP_W'(GROUPS - 1));
  assign emit_shift = data_cycle && !emit_load;

  // Staging ownership: the sender first, otherwise group 0 of the oldest ready codeword
  always_comb begin
    media_fill_start = 1'b0;
    media_fill_abort = 1'b0;
    media_fill_group = '0;
    if (start_take) begin
      media_fill_start = 1'b1;
      media_fill_group = GROUP_W'(1);
    end else if (stage_send_q && cut) begin
      media_fill_abort = 1'b1;
    end else if (group_end && group_q < GROUP_W'(GROUPS - 2)) begin
      media_fill_start = 1'b1;
      media_fill_group = group_q + GROUP_W'(2);
    end else if (!stage_send_q) begin
      if (stage_q != STAGE_EMPTY && !(head_ready && stage_buf_q == head_buf)) begin
        media_fill_abort = 1'b1;
      end else if (stage_q == STAGE_EMPTY && head_ready) begin
        media_fill_start = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q       <= STAGE_EMPTY;
      stage_buf_q   <= 1'b0;
      stage_group_q <= '0;
      stage_send_q  <= 1'b0;
    end else begin
      if (media_fill_start) begin
        stage_q       <= STAGE_FILL;
        stage_group_q <= media_fill_group;
        if (!start_take && !stage_send_q) stage_buf_q <= head_buf;
        stage_send_q <= start_take || stage_send_q;
      end else if (media_fill_abort || (group_end && stage_send_q)) begin
        stage_q      <= STAGE_EMPTY;
        stage_send_q <= 1'b0;
      end else if (media_fill_done && stage_q == STAGE_FILL) begin
        stage_q <= STAGE_FULL;
      end
    end
  end

  assign media_buf = stage_buf_q;

endmodule
