// Testbench of the iteration scheduler, with behavioural stand-ins for the
// sequencer, the receive path, the two decoders and the global bank
module tb_kr_sched
  import kr_pkg::*;
#(
    parameter int unsigned DEC_CPC = 2
);
  localparam int unsigned TAGS = CMD_QUEUE_DEPTH;
  localparam int unsigned PAYLOAD_BYTES = PAYLOAD_BITS / 8;
  localparam int unsigned PERIOD = FULL_RATE_CYCLES;
  localparam int unsigned GATE_DELAY = 8;
  localparam int unsigned RX_CYCLES = 5425;
  localparam int unsigned DECIDE_CYCLES = 4000;
  localparam int unsigned LOAD_CYCLES = 100;
  localparam int unsigned EXPORT_CYCLES = 98;
  localparam int unsigned HD_BEATS = (PAYLOAD_CIRCS + DEC_CPC - 1) / DEC_CPC;
  localparam int unsigned WATCHDOG = 800_000;
  localparam int ABORT_NONE = 0;
  localparam int ABORT_PASS = 1;
  localparam int ABORT_ROUND = 2;

  logic clk;
  logic rst_n;
  logic sector_pulse;

  logic sched_seq_admit;
  logic [SLOT_W-1:0] sched_seq_slot;
  logic seq_rx_start;
  rx_cmd_t seq_rx_cmd;
  profile_t seq_rx_profile;
  logic rx_seq_busy;
  logic sched_seq_cpl_valid;
  logic seq_sched_cpl_ready;
  rd_cpl_t sched_seq_cpl;
  logic seq_sched_data_req;
  logic [RBUF_W-1:0] seq_sched_data_rbuf;
  logic sched_seq_data_valid;
  logic seq_sched_data_ready;
  logic [AXIS_W-1:0] sched_seq_data;
  logic sched_seq_data_last;
  logic fe_eq_valid;
  logic fe_eq_first;
  logic [LANES-1:0] fe_eq_erasure;
  logic sync_sched_done;
  mark_e sync_sched_mark;
  logic ilv_sched_rx_done;
  logic ilv_sched_gdet_ready;
  logic [GLOBAL_PASSES-1:0] ilv_sched_gdet_done;
  logic sched_ilv_rx_start;
  logic [SLOT_W-1:0] sched_ilv_rx_slot;
  logic sched_ilv_gdet_start;
  logic [SLOT_W-1:0] sched_ilv_gdet_slot;
  logic [GLOBAL_PASSES-1:0] sched_ilv_gdet_abort;
  logic [DECODERS-1:0][SLOT_W-1:0] sched_ilv_ldpc_slot;
  logic [DECODERS-1:0] sched_ilv_ldpc_export;
  logic [TARGET_TAPS-1:0][TARGET_W-1:0] sched_gdet_target;
  logic [7:0] sched_gdet_llr_scale;
  logic [DECODERS-1:0] sched_ldpc_start;
  logic [DECODERS-1:0][2:0] sched_ldpc_local_iters;
  logic [DECODERS-1:0] sched_ldpc_abort;
  logic [DECODERS-1:0] ldpc_sched_busy;
  logic [DECODERS-1:0] ldpc_ilv_load_req;
  logic [DECODERS-1:0] ldpc_sched_done;
  logic [DECODERS-1:0] ldpc_sched_converged;
  logic [DECODERS-1:0][2:0] ldpc_sched_iters;
  logic [DECODERS-1:0] ldpc_sched_hd_valid;
  logic [DECODERS-1:0][7:0] ldpc_sched_hd_circ;
  logic [DECODERS-1:0][DEC_CPC-1:0][CIRC_BITS-1:0] ldpc_sched_hd;
  logic [DECODERS-1:0] sched_ldpc_hd_ready;

  kr_sched #(
      .LLR_W  (6),
      .DEC_CPC(DEC_CPC)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sector_pulse          (sector_pulse),
      .sched_seq_admit       (sched_seq_admit),
      .sched_seq_slot        (sched_seq_slot),
      .seq_rx_start          (seq_rx_start),
      .seq_rx_cmd            (seq_rx_cmd),
      .seq_rx_profile        (seq_rx_profile),
      .rx_seq_busy           (rx_seq_busy),
      .sched_seq_cpl_valid   (sched_seq_cpl_valid),
      .seq_sched_cpl_ready   (seq_sched_cpl_ready),
      .sched_seq_cpl         (sched_seq_cpl),
      .seq_sched_data_req    (seq_sched_data_req),
      .seq_sched_data_rbuf   (seq_sched_data_rbuf),
      .sched_seq_data_valid  (sched_seq_data_valid),
      .seq_sched_data_ready  (seq_sched_data_ready),
      .sched_seq_data        (sched_seq_data),
      .sched_seq_data_last   (sched_seq_data_last),
      .seq_sched_epoch       (2'd0),
      .fe_eq_valid           (fe_eq_valid),
      .fe_eq_first           (fe_eq_first),
      .fe_eq_erasure         (fe_eq_erasure),
      .sync_sched_done       (sync_sched_done),
      .sync_sched_mark       (sync_sched_mark),
      .ilv_sched_rx_done     (ilv_sched_rx_done),
      .ilv_sched_gdet_ready  (ilv_sched_gdet_ready),
      .ilv_sched_gdet_done   (ilv_sched_gdet_done),
      .sched_ilv_rx_start    (sched_ilv_rx_start),
      .sched_ilv_rx_slot     (sched_ilv_rx_slot),
      .sched_ilv_gdet_start  (sched_ilv_gdet_start),
      .sched_ilv_gdet_slot   (sched_ilv_gdet_slot),
      .sched_ilv_gdet_abort  (sched_ilv_gdet_abort),
      .sched_ilv_ldpc_slot   (sched_ilv_ldpc_slot),
      .sched_ilv_ldpc_export (sched_ilv_ldpc_export),
      .sched_gdet_target     (sched_gdet_target),
      .sched_gdet_llr_scale  (sched_gdet_llr_scale),
      .sched_ldpc_start      (sched_ldpc_start),
      .sched_ldpc_local_iters(sched_ldpc_local_iters),
      .sched_ldpc_abort      (sched_ldpc_abort),
      .ldpc_sched_busy       (ldpc_sched_busy),
      .ldpc_ilv_load_req     (ldpc_ilv_load_req),
      .ldpc_sched_done       (ldpc_sched_done),
      .ldpc_sched_converged  (ldpc_sched_converged),
      .ldpc_sched_iters      (ldpc_sched_iters),
      .ldpc_sched_hd_valid   (ldpc_sched_hd_valid),
      .ldpc_sched_hd_circ    (ldpc_sched_hd_circ),
      .ldpc_sched_hd         (ldpc_sched_hd),
      .sched_ldpc_hd_ready   (sched_ldpc_hd_ready)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  int unsigned cycle;
  int errors;
  int unsigned period;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  // Sector plan, by tag
  typedef struct {
    logic [47:0] lba;
    logic [31:0] seed;
    logic [1:0]  global_iters;
    logic [2:0]  local_iters;
    int          converge_round;
    int          converge_iters;
    int          round_cycles;
    int          first_round_cycles;
    int          pass_cycles;
    int          second_pass_cycles;
    mark_e       mark;
    int          erasure_percent;
    logic [2:0]  deadline_pulses;
    int          expect_abort;
    bit          bad_crc;
    bit          bad_tag;
    status_e     expect_status;
    int          expect_global;
    int          expect_local;
  } plan_t;

  plan_t plan[TAGS];
  logic [7:0] payload[TAGS][PAYLOAD_BYTES];
  logic [CIRC_BITS*(PAYLOAD_CIRCS+1)-1:0] codeword[TAGS];
  int expect_erasures[TAGS];
  int erasure_checks;
  bit done_tag[TAGS];
  status_e seen_status[TAGS];
  int rounds_run[TAGS];

  // Reference CRC, byte-wise as zlib defines it
  function automatic logic [31:0] crc32_bytes(input logic [7:0] data[PAYLOAD_BYTES],
                                              input int count);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < count; i++) begin
      crc = crc ^ {24'h0, data[i]};
      for (int k = 0; k < 8; k++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  // Scrambler sequence from the recurrence m[k+32] = m[k+31]^m[k+30]^m[k+10]^m[k]
  function automatic void build_codeword(input int tag);
    logic m[PAYLOAD_BITS];
    logic [31:0] seed;
    seed = plan[tag].seed;
    for (int k = 0; k < 32; k++) begin
      m[k] = seed[31-k];
    end
    for (int k = 32; k < PAYLOAD_BITS; k++) begin
      m[k] = m[k-1] ^ m[k-2] ^ m[k-22] ^ m[k-32];
    end
    codeword[tag] = '0;
    for (int j = 0; j < PAYLOAD_BITS; j++) begin
      codeword[tag][j] = payload[tag][j/8][j%8] ^ m[j];
    end
  endfunction

  function automatic void make_sector(input int tag, input logic [47:0] lba);
    logic [31:0] crc;
    logic [31:0] tag_field;
    plan[tag].lba  = lba;
    plan[tag].seed = $urandom();
    if (plan[tag].seed == 0) plan[tag].seed = 32'h1;
    for (int i = 0; i < USER_BYTES; i++) begin
      payload[tag][i] = 8'($urandom());
    end
    crc = crc32_bytes(payload[tag], USER_BYTES);
    tag_field = plan[tag].bad_tag ? (lba[31:0] ^ 32'h0000_0100) : lba[31:0];
    for (int i = 0; i < 4; i++) begin
      payload[tag][USER_BYTES+i]   = crc[8*i+:8];
      payload[tag][USER_BYTES+4+i] = tag_field[8*i+:8];
    end
    if (plan[tag].bad_crc) begin
      payload[tag][17] = payload[tag][17] ^ 8'h20;
    end
    build_codeword(tag);
  endfunction

  function automatic void plan_sector(input int tag, input int converge_round,
                                      input int round_cycles, input int pass_cycles,
                                      input status_e expect_status, input int expect_global);
    plan[tag] = '{default: '0, mark: MARK_SM1, expect_status: ST_OK};
    plan[tag].global_iters = 2'd3;
    plan[tag].local_iters = 3'd4;
    plan[tag].converge_round = converge_round;
    plan[tag].converge_iters = 2;
    plan[tag].round_cycles = round_cycles;
    plan[tag].pass_cycles = pass_cycles;
    plan[tag].mark = MARK_SM1;
    plan[tag].erasure_percent = 3;
    plan[tag].deadline_pulses = 3'd4;
    plan[tag].expect_abort = ABORT_NONE;
    plan[tag].expect_status = expect_status;
    plan[tag].expect_global = expect_global;
    plan[tag].expect_local = (expect_global == 0) ? 0 :
        (converge_round == expect_global ? 4 * (expect_global - 1) + 2 : 4 * expect_global);
    done_tag[tag] = 1'b0;
    rounds_run[tag] = 0;
    round_start_cycle[tag].delete();
    round_start_decoder[tag].delete();
    round_end_cycle[tag].delete();
  endfunction

  // Receive path stand-in: framing decision and receive end at fixed delays
  int rx_start_cycle[$];
  int rx_start_tag[$];
  int rx_decide_cycle[$];
  int rx_decide_tag[$];
  int slot_tag[SLOTS];

  always @(posedge clk) begin
    sync_sched_done   <= 1'b0;
    sync_sched_mark   <= MARK_NONE;
    ilv_sched_rx_done <= 1'b0;
    if (sched_ilv_rx_start) begin
      rx_start_cycle.push_back(cycle);
      rx_start_tag.push_back(seq_rx_cmd.tag);
      rx_decide_cycle.push_back(cycle);
      rx_decide_tag.push_back(seq_rx_cmd.tag);
      slot_tag[sched_ilv_rx_slot] <= seq_rx_cmd.tag;
    end
    if (rx_decide_cycle.size() != 0 && cycle == rx_decide_cycle[0] + DECIDE_CYCLES) begin
      sync_sched_done <= 1'b1;
      sync_sched_mark <= plan[rx_decide_tag[0]].mark;
      void'(rx_decide_cycle.pop_front());
      void'(rx_decide_tag.pop_front());
    end
    if (rx_start_cycle.size() != 0 && cycle == rx_start_cycle[0] + RX_CYCLES) begin
      ilv_sched_rx_done <= 1'b1;
      void'(rx_start_cycle.pop_front());
      void'(rx_start_tag.pop_front());
    end
  end

  // Front-end stand-in. A record is RECORD_WORDS words, one a cycle, from a
  // marked first word that comes FIRST_DELAY_MIN to FIRST_DELAY_MAX cycles
  // after its start, so at full rate the next start can come before the
  // record ends. Outside the records words come at random with many
  // erasures, as the rest of a gate held past its record does, and are never
  // counted.
  localparam int FIRST_DELAY_MIN = 11;
  localparam int FIRST_DELAY_MAX = 22;
  localparam int OUTSIDE_ERASURE_PERCENT = 60;
  int first_cycle;
  int first_tag;
  int erasure_left;
  int erasure_tag;
  int erasure_count;

  always @(posedge clk) begin
    logic [LANES-1:0] flags;
    bit first;
    int percent;
    first = (first_cycle >= 0) && (int'(cycle) >= first_cycle);
    percent = first ? plan[first_tag].erasure_percent :
        (erasure_left > 0) ? plan[erasure_tag].erasure_percent : OUTSIDE_ERASURE_PERCENT;
    for (int i = 0; i < LANES; i++) begin
      flags[i] = ($urandom_range(99) < percent);
    end
    fe_eq_valid   <= first || (erasure_left > 0) || ($urandom_range(1) == 0);
    fe_eq_first   <= first;
    fe_eq_erasure <= flags;
    if (seq_rx_start) begin
      first_cycle <= int'(cycle) + $urandom_range(FIRST_DELAY_MAX, FIRST_DELAY_MIN);
      first_tag   <= seq_rx_cmd.tag;
    end else if (first) begin
      first_cycle <= -1;
    end
    if (first) begin
      erasure_left  <= int'(RECORD_WORDS) - 1;
      erasure_tag   <= first_tag;
      erasure_count <= $countones(flags);
    end else if (erasure_left > 0) begin
      erasure_left  <= erasure_left - 1;
      erasure_count <= erasure_count + $countones(flags);
      if (erasure_left == 1) begin
        expect_erasures[erasure_tag] <= erasure_count + $countones(flags);
      end
    end
  end

  // Global bank stand-in. A pass of programmed length always runs to its
  // end, and the buffer feeds the bank for the first FEED_PERCENT of it. The
  // next pass may start once the feed has ended, on the other context, so two
  // passes can be in flight. Passes take the contexts in turn and end in the
  // order in which they started.
  localparam int FEED_PERCENT = 80;
  int det_left[GLOBAL_PASSES];
  int det_tag[GLOBAL_PASSES];
  bit det_aborted[GLOBAL_PASSES];
  int det_feed_left;
  int det_next;
  int det_in_flight;
  int det_overlap_cycles;
  int det_order[$];
  int det_start_cycle[TAGS][$];

  assign ilv_sched_gdet_ready = rst_n && (det_feed_left == 0) && (det_left[det_next] == 0);

  always @(posedge clk) begin
    int in_flight;
    ilv_sched_gdet_done <= '0;
    if (!rst_n) begin
      det_feed_left <= 0;
      det_next <= 0;
      foreach (det_left[p]) det_left[p] <= 0;
    end else begin
      for (int p = 0; p < GLOBAL_PASSES; p++) begin
        if (sched_ilv_gdet_start && (det_next == p)) begin
          int length;
          int tag;
          tag = slot_tag[sched_ilv_gdet_slot];
          if (!ilv_sched_gdet_ready) fail("global pass started while the buffer is not ready");
          length = (det_start_cycle[tag].size() == 1 && plan[tag].second_pass_cycles != 0) ?
              plan[tag].second_pass_cycles : plan[tag].pass_cycles;
          det_tag[p] <= tag;
          det_left[p] <= length;
          det_feed_left <= (length * FEED_PERCENT) / 100;
          det_aborted[p] <= 1'b0;
          det_next <= (det_next + 1) % GLOBAL_PASSES;
          det_order.push_back(tag);
          det_start_cycle[tag].push_back(cycle);
          if (sched_gdet_llr_scale != 8'(8'h20 + tag)) fail("pass LLR scale is not the sector's");
        end else if (det_left[p] > 1) begin
          det_left[p] <= det_left[p] - 1;
        end else if (det_left[p] == 1) begin
          det_left[p] <= 0;
          ilv_sched_gdet_done[p] <= 1'b1;
        end
        if (sched_ilv_gdet_abort[p]) begin
          if (det_left[p] == 0) fail($sformatf("abort of pass %0d with no pass", p));
          det_aborted[p] <= 1'b1;
        end
      end
      if (!sched_ilv_gdet_start && (det_feed_left > 0)) det_feed_left <= det_feed_left - 1;
      in_flight = 0;
      foreach (det_left[p]) in_flight += int'(det_left[p] != 0);
      det_in_flight <= in_flight;
      if (in_flight == GLOBAL_PASSES) det_overlap_cycles <= det_overlap_cycles + 1;
    end
  end

  function automatic bit det_running(input int tag);
    for (int p = 0; p < GLOBAL_PASSES; p++) begin
      if (det_left[p] != 0 && det_tag[p] == tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Decoder stand-ins, one for each decoder
  typedef enum int {
    D_IDLE,
    D_LOAD,
    D_RUN,
    D_HARD,
    D_EXPORT,
    D_DONE,
    D_DRAIN
  } dec_phase_e;

  dec_phase_e dec_phase[DECODERS];
  int dec_left[DECODERS];
  int dec_tag[DECODERS];
  int dec_beat[DECODERS];
  bit dec_converge[DECODERS];
  bit dec_export_enable[DECODERS];
  int load_end_cycle[DECODERS];
  int load_end_slot[DECODERS];
  int round_start_cycle[TAGS][$];
  int round_start_decoder[TAGS][$];
  int round_end_cycle[TAGS][$];
  int rounds_by_decoder[DECODERS];
  int exports_by_decoder[DECODERS];
  int hard_by_decoder[DECODERS];
  int hard_overlap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < DECODERS; d++) begin
        dec_phase[d]            <= D_IDLE;
        ldpc_sched_busy[d]      <= 1'b0;
        ldpc_ilv_load_req[d]    <= 1'b0;
        ldpc_sched_done[d]      <= 1'b0;
        ldpc_sched_converged[d] <= 1'b0;
        ldpc_sched_iters[d]     <= '0;
        ldpc_sched_hd_valid[d]  <= 1'b0;
        load_end_cycle[d]       <= -1;
      end
    end else begin
      for (int d = 0; d < DECODERS; d++) begin
        ldpc_sched_done[d]     <= 1'b0;
        ldpc_sched_hd_valid[d] <= 1'b0;
        if (sched_ldpc_abort[d] && dec_phase[d] != D_IDLE && dec_phase[d] != D_DRAIN) begin
          dec_phase[d]         <= D_DRAIN;
          dec_left[d]          <= 12;
          ldpc_ilv_load_req[d] <= 1'b0;
        end else begin
          case (dec_phase[d])
            D_IDLE: begin
              if (sched_ldpc_start[d]) begin
                int tag;
                tag = slot_tag[sched_ilv_ldpc_slot[d]];
                for (int e = 0; e < DECODERS; e++) begin
                  if (e != d && dec_phase[e] inside {D_LOAD, D_RUN, D_EXPORT} && dec_tag[e] == tag)
                    fail($sformatf("tag %0d started on decoder %0d while on decoder %0d", tag, d, e
                         ));
                end
                dec_tag[d] <= tag;
                rounds_run[tag] <= rounds_run[tag] + 1;
                round_start_cycle[tag].push_back(cycle);
                round_start_decoder[tag].push_back(d);
                rounds_by_decoder[d] <= rounds_by_decoder[d] + 1;
                if (sched_ilv_ldpc_export[d]) exports_by_decoder[d] <= exports_by_decoder[d] + 1;
                dec_converge[d] <= (plan[tag].converge_round == rounds_run[tag] + 1);
                dec_export_enable[d] <= sched_ilv_ldpc_export[d];
                ldpc_sched_busy[d] <= 1'b1;
                ldpc_ilv_load_req[d] <= 1'b1;
                dec_left[d] <= LOAD_CYCLES;
                dec_phase[d] <= D_LOAD;
                if (sched_ldpc_local_iters[d] != plan[tag].local_iters)
                  fail("round limit is not the sector's");
              end
            end
            D_LOAD: begin
              if (dec_left[d] == 1) begin
                ldpc_ilv_load_req[d] <= 1'b0;
                load_end_cycle[d] <= cycle;
                load_end_slot[d] <= sched_ilv_ldpc_slot[d];
                dec_phase[d] <= D_RUN;
                dec_left[d] <= ((rounds_run[dec_tag[d]] == 1 &&
                                 plan[dec_tag[d]].first_round_cycles != 0) ?
                                plan[dec_tag[d]].first_round_cycles : plan[dec_tag[d]].round_cycles) -
                    LOAD_CYCLES - EXPORT_CYCLES;
              end else begin
                dec_left[d] <= dec_left[d] - 1;
              end
            end
            D_RUN: begin
              if (dec_left[d] <= 1) begin
                dec_phase[d] <= dec_converge[d] ? D_HARD : D_EXPORT;
                dec_beat[d]  <= 0;
                dec_left[d]  <= EXPORT_CYCLES;
                if (dec_converge[d]) hard_by_decoder[d] <= hard_by_decoder[d] + 1;
              end else begin
                dec_left[d] <= dec_left[d] - 1;
              end
            end
            D_HARD: begin
              int beat;
              beat = dec_beat[d];
              ldpc_sched_hd_valid[d] <= 1'b1;
              ldpc_sched_hd_circ[d]  <= 8'(DEC_CPC * beat);
              for (int c = 0; c < DEC_CPC; c++) begin
                ldpc_sched_hd[d][c] <= codeword[dec_tag[d]][CIRC_BITS*(DEC_CPC*beat+c)+:CIRC_BITS];
              end
              if (beat == HD_BEATS - 1) begin
                dec_phase[d] <= D_DONE;
                dec_left[d]  <= 2;
              end else begin
                dec_beat[d] <= beat + 1;
              end
            end
            D_EXPORT: begin
              // The slot of a last round may already belong to a new reception
              if (dec_left[d] == EXPORT_CYCLES && dec_export_enable[d] != sched_ilv_ldpc_export[d])
                fail("export enable changed during the round");
              if (dec_left[d] == 1) begin
                dec_phase[d] <= D_DONE;
                dec_left[d]  <= 2;
              end else begin
                dec_left[d] <= dec_left[d] - 1;
              end
            end
            D_DONE: begin
              if (dec_left[d] == 1) begin
                ldpc_sched_done[d] <= 1'b1;
                ldpc_sched_converged[d] <= dec_converge[d];
                ldpc_sched_iters[d] <= dec_converge[d] ? 3'(plan[dec_tag[d]].converge_iters) : 3'd4;
                ldpc_sched_busy[d] <= 1'b0;
                round_end_cycle[dec_tag[d]].push_back(cycle);
                dec_phase[d] <= D_IDLE;
              end else begin
                dec_left[d] <= dec_left[d] - 1;
              end
            end
            D_DRAIN: begin
              if (dec_left[d] == 1) begin
                ldpc_sched_busy[d] <= 1'b0;
                dec_phase[d]       <= D_IDLE;
              end else begin
                dec_left[d] <= dec_left[d] - 1;
              end
            end
            default: dec_phase[d] <= D_IDLE;
          endcase
        end
      end
      if (ldpc_sched_hd_valid[0] && ldpc_sched_hd_valid[1]) hard_overlap <= hard_overlap + 1;
    end
  end

  // Slot release at the last load: two cycles after the load of a round
  // without export, the slot is no longer held
  always @(posedge clk) begin
    for (int d = 0; d < DECODERS; d++) begin
      if (load_end_cycle[d] >= 0 && cycle == load_end_cycle[d] + 2 && !dec_export_enable[d]) begin
        if (u_dut.u_jobs.slot_held[load_end_slot[d]]) fail("slot still held after the last load");
      end
    end
  end

  // Sequencer stand-in: completions and data
  int data_queue_tag [$];
  int data_queue_rbuf[$];
  int completions;
  int stall_cpl;
  int data_tag;
  int data_beat;
  bit data_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_sched_cpl_ready  <= 1'b0;
      seq_sched_data_req   <= 1'b0;
      seq_sched_data_ready <= 1'b0;
      data_active          <= 1'b0;
    end else begin
      seq_sched_cpl_ready  <= (stall_cpl == 0) && ($urandom_range(3) != 0);
      seq_sched_data_ready <= ($urandom_range(4) != 0);
      seq_sched_data_req   <= 1'b0;
      if (sched_seq_cpl_valid && seq_sched_cpl_ready) begin
        int tag;
        tag = sched_seq_cpl.tag;
        completions <= completions + 1;
        if (done_tag[tag]) fail($sformatf("second completion for tag %0d", tag));
        done_tag[tag] <= 1'b1;
        seen_status[tag] <= sched_seq_cpl.status;
        if (sched_seq_cpl.status != plan[tag].expect_status)
          fail($sformatf(
               "tag %0d status %s, expected %s",
               tag,
               sched_seq_cpl.status.name(),
               plan[tag].expect_status.name()
               ));
        if (int'(sched_seq_cpl.global_iters) != plan[tag].expect_global)
          fail($sformatf(
               "tag %0d global iterations %0d, expected %0d",
               tag,
               sched_seq_cpl.global_iters,
               plan[tag].expect_global
               ));
        if (int'(sched_seq_cpl.local_iters) != plan[tag].expect_local)
          fail($sformatf(
               "tag %0d local iterations %0d, expected %0d",
               tag,
               sched_seq_cpl.local_iters,
               plan[tag].expect_local
               ));
        if (sched_seq_cpl.mark != plan[tag].mark)
          fail($sformatf("tag %0d mark %0d", tag, sched_seq_cpl.mark));
        if (int'(sched_seq_cpl.erasures) != expect_erasures[tag])
          fail($sformatf(
               "tag %0d erasures %0d, expected %0d",
               tag,
               sched_seq_cpl.erasures,
               expect_erasures[tag]
               ));
        else if (expect_erasures[tag] != 0) erasure_checks++;
        if (sched_seq_cpl.status == ST_OK) begin
          data_queue_tag.push_back(tag);
          data_queue_rbuf.push_back(sched_seq_cpl.rbuf);
        end
        $display("%0d: completion tag %0d %s global %0d local %0d erasures %0d", cycle, tag,
                 sched_seq_cpl.status.name(), sched_seq_cpl.global_iters,
                 sched_seq_cpl.local_iters, sched_seq_cpl.erasures);
      end
      if (!data_active && data_queue_tag.size() != 0 && $urandom_range(7) == 0) begin
        seq_sched_data_req  <= 1'b1;
        seq_sched_data_rbuf <= RBUF_W'(data_queue_rbuf[0]);
        data_tag            <= data_queue_tag[0];
        data_beat           <= 0;
        data_active         <= 1'b1;
        void'(data_queue_tag.pop_front());
        void'(data_queue_rbuf.pop_front());
      end
      if (sched_seq_data_valid && seq_sched_data_ready) begin
        logic [AXIS_W-1:0] want;
        if (!data_active) fail("data beat with no request");
        for (int i = 0; i < AXIS_BYTES; i++) begin
          want[8*i+:8] = payload[data_tag][AXIS_BYTES*data_beat+i];
        end
        if (sched_seq_data != want)
          fail($sformatf("tag %0d data beat %0d differs", data_tag, data_beat));
        if (sched_seq_data_last != (data_beat == int'(USER_BEATS) - 1))
          fail($sformatf("tag %0d last on beat %0d", data_tag, data_beat));
        data_beat <= data_beat + 1;
        if (sched_seq_data_last) data_active <= 1'b0;
      end
    end
  end

  // The scheduler takes the sector pulse through an input register, so the
  // job records see it a cycle after the port, and aborts come in the cycle
  // after that
  logic pulse_seen = 1'b0;
  logic pulse_q = 1'b0;
  int det_aborts;
  int dec_aborts;
  int dec_aborts_by[DECODERS];
  int aborts_while_streaming;

  always @(posedge clk) begin
    pulse_seen <= sector_pulse;
    pulse_q <= pulse_seen;
    if (rst_n && (sched_ilv_gdet_abort != '0 || sched_ldpc_abort != '0)) begin
      if (!pulse_q) fail("abort not two cycles after a sector pulse");
      det_aborts += $countones(sched_ilv_gdet_abort);
      for (int d = 0; d < DECODERS; d++) begin
        if (sched_ldpc_abort[d]) begin
          dec_aborts++;
          dec_aborts_by[d]++;
        end
      end
      if (rx_seq_busy) aborts_while_streaming++;
      $display("%0d: abort, passes %b decoders %b, reception open %0b", cycle,
               sched_ilv_gdet_abort, sched_ldpc_abort, rx_seq_busy);
    end
  end

  // Deadline model from the stand-ins. At a sector's deadline pulse, as the
  // job records see it, a pass or a round that is still running for it must
  // be aborted in the next cycle, except a last round past its load or a
  // round writing hard decisions.
  int pulse_count;
  int deadline_pulse[TAGS];
  int last_pulse_cycle;
  int own_pulse_cycle[TAGS];
  bit deadline_seen[TAGS];
  logic [GLOBAL_PASSES-1:0] want_det_abort;
  logic [DECODERS-1:0] want_dec_abort;
  bit check_aborts;

  always @(posedge clk) begin
    logic [DECODERS-1:0] want_rounds;
    logic [GLOBAL_PASSES-1:0] want_passes;
    want_rounds = '0;
    want_passes = '0;
    if (pulse_seen) begin
      pulse_count <= pulse_count + 1;
      last_pulse_cycle <= cycle;
    end
    if (seq_rx_start) begin
      deadline_pulse[seq_rx_cmd.tag] <= pulse_count +
          ((seq_rx_profile.deadline_pulses == 0) ? 4 : int'(seq_rx_profile.deadline_pulses));
      deadline_seen[seq_rx_cmd.tag] <= 1'b0;
      own_pulse_cycle[seq_rx_cmd.tag] <= last_pulse_cycle;
    end
    if (pulse_seen) begin
      for (int t = 0; t < TAGS; t++) begin
        if (!done_tag[t] && !deadline_seen[t] && deadline_pulse[t] == pulse_count + 1) begin
          int want;
          int last_round;
          bit pass_running;
          bit round_running;
          logic [DECODERS-1:0] running_on;
          last_round = (plan[t].global_iters == 0) ? 3 : int'(plan[t].global_iters);
          pass_running = det_running(t) ||
              (sched_ilv_gdet_start && slot_tag[sched_ilv_gdet_slot] == t);
          for (int p = 0; p < GLOBAL_PASSES; p++) begin
            if ((det_left[p] != 0 && det_tag[p] == t) ||
                (sched_ilv_gdet_start && det_next == p && slot_tag[sched_ilv_gdet_slot] == t))
              want_passes[p] = 1'b1;
          end
          for (int d = 0; d < DECODERS; d++) begin
            running_on[d] = (dec_tag[d] == t && dec_phase[d] == D_LOAD) ||
                (dec_tag[d] == t && dec_phase[d] inside {D_RUN, D_EXPORT, D_DONE} &&
                 rounds_run[t] < last_round) ||
                (sched_ldpc_start[d] && slot_tag[sched_ilv_ldpc_slot[d]] == t);
          end
          round_running = (running_on != '0);
          want = pass_running ? ABORT_PASS : (round_running ? ABORT_ROUND : ABORT_NONE);
          deadline_seen[t] <= 1'b1;
          want_rounds = want_rounds | running_on;
          $display("%0d: deadline pulse %0d of tag %0d, pass %0b round %0b (round %0d)", cycle,
                   pulse_count + 1, t, pass_running, round_running, rounds_run[t]);
          if (check_aborts && want != plan[t].expect_abort)
            fail($sformatf(
                 "tag %0d at its deadline pulse needs abort kind %0d, plan expects %0d",
                 t,
                 want,
                 plan[t].expect_abort
                 ));
        end
      end
    end
    want_dec_abort <= want_rounds;
    want_det_abort <= want_passes;
    if (check_aborts && pulse_q) begin
      if (sched_ilv_gdet_abort != want_det_abort)
        fail($sformatf(
             "pass aborts %b after a pulse, expected %b", sched_ilv_gdet_abort, want_det_abort));
      if (sched_ldpc_abort != want_dec_abort)
        fail($sformatf(
             "round aborts %b after a pulse, expected %b", sched_ldpc_abort, want_dec_abort));
    end
  end

  // Engine order from the stand-ins. A job waits for a decoder from the end
  // of its reception, when it was framed, or of its pass, and for the global
  // bank from a failed round that was not its last. A free engine must take a
  // waiting job within a few cycles, and it must take the one with the nearest
  // deadline pulse, the older of two with the same pulse.
  localparam int GRANT_DELAY = 6;
  int round_wait_since[TAGS];
  int pass_wait_since[TAGS];
  int admit_seq[TAGS];
  int admit_count;
  int decoder_idle_cycles[DECODERS];
  int bank_idle_cycles;
  int rx_open_tag[$];
  int order_checks;

  function automatic bit comes_first(input int tag, input int other);
    return (deadline_pulse[tag] < deadline_pulse[other]) ||
        ((deadline_pulse[tag] == deadline_pulse[other]) && (admit_seq[tag] < admit_seq[other]));
  endfunction

  task automatic check_pick(input string engine, input int tag, input int waits[TAGS]);
    for (int u = 0; u < TAGS; u++) begin
      if (u != tag && waits[u] >= 0 && waits[u] <= int'(cycle) - GRANT_DELAY && !comes_first(
              tag, u
          ))
        fail($sformatf(
             "%s went to tag %0d while tag %0d with an earlier deadline waited", engine, tag, u));
    end
    order_checks++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (round_wait_since[t]) round_wait_since[t] <= -1;
      foreach (pass_wait_since[t]) pass_wait_since[t] <= -1;
      foreach (decoder_idle_cycles[d]) decoder_idle_cycles[d] <= 0;
      bank_idle_cycles <= 0;
      rx_open_tag.delete();
    end else begin
      if (seq_rx_start) begin
        admit_seq[seq_rx_cmd.tag] <= admit_count;
        admit_count <= admit_count + 1;
        rx_open_tag.push_back(seq_rx_cmd.tag);
      end
      if (ilv_sched_rx_done && rx_open_tag.size() != 0) begin
        int tag;
        tag = rx_open_tag.pop_front();
        if (plan[tag].mark != MARK_NONE && !deadline_seen[tag]) round_wait_since[tag] <= cycle;
      end
      for (int p = 0; p < GLOBAL_PASSES; p++) begin
        if (ilv_sched_gdet_done[p] && !det_aborted[p]) round_wait_since[det_tag[p]] <= cycle;
      end
      for (int d = 0; d < DECODERS; d++) begin
        int last_round;
        last_round = (plan[dec_tag[d]].global_iters == 0) ? 3 : int'(plan[dec_tag[d]].global_iters);
        if (ldpc_sched_done[d] && !ldpc_sched_converged[d] && rounds_run[dec_tag[d]] < last_round &&
            !deadline_seen[dec_tag[d]])
          pass_wait_since[dec_tag[d]] <= cycle;
        if (sched_ldpc_start[d]) begin
          int tag;
          tag = slot_tag[sched_ilv_ldpc_slot[d]];
          check_pick($sformatf("decoder %0d", d), tag, round_wait_since);
          round_wait_since[tag] <= -1;
        end
        decoder_idle_cycles[d] <= (dec_phase[d] == D_IDLE) ? decoder_idle_cycles[d] + 1 : 0;
      end
      if (sched_ilv_gdet_start) begin
        int tag;
        tag = slot_tag[sched_ilv_gdet_slot];
        check_pick("global bank", tag, pass_wait_since);
        pass_wait_since[tag] <= -1;
      end
      bank_idle_cycles <= (ilv_sched_gdet_ready && !sched_ilv_gdet_start) ? bank_idle_cycles + 1 : 0;
      for (int t = 0; t < TAGS; t++) begin
        if (deadline_seen[t]) begin
          round_wait_since[t] <= -1;
          pass_wait_since[t]  <= -1;
        end else begin
          if (pass_wait_since[t] >= 0 && pass_wait_since[t] == int'(cycle) - 2 * GRANT_DELAY &&
              bank_idle_cycles >= 2 * GRANT_DELAY)
            fail($sformatf("global bank idle while tag %0d waits", t));
          for (int d = 0; d < DECODERS; d++) begin
            if (round_wait_since[t] >= 0 && round_wait_since[t] == int'(cycle) - 2 * GRANT_DELAY &&
                decoder_idle_cycles[d] >= 2 * GRANT_DELAY)
              fail($sformatf("decoder %0d idle while tag %0d waits", d, t));
          end
        end
      end
    end
  end

  // Read starts and sector pulses
  int admitted;
  int refused;

  task automatic sector(input int tag, input bit expect_admit);
    sector_pulse <= 1'b1;
    @(posedge clk);
    sector_pulse <= 1'b0;
    repeat (GATE_DELAY - 1) @(posedge clk);
    if (sched_seq_admit) begin
      seq_rx_start <= 1'b1;
      seq_rx_cmd.tag <= CMD_TAG_W'(tag);
      seq_rx_cmd.slot <= sched_seq_slot;
      seq_rx_cmd.lba <= plan[tag].lba;
      seq_rx_cmd.seed <= plan[tag].seed;
      seq_rx_profile.global_iters <= plan[tag].global_iters;
      seq_rx_profile.local_iters <= plan[tag].local_iters;
      seq_rx_profile.deadline_pulses <= plan[tag].deadline_pulses;
      seq_rx_profile.llr_scale <= 8'(8'h20 + tag);
      admitted++;
      @(posedge clk);
      seq_rx_start <= 1'b0;
      if (!expect_admit) fail($sformatf("tag %0d admitted, expected a refusal", tag));
      repeat (period - GATE_DELAY - 1) @(posedge clk);
    end else begin
      refused++;
      if (expect_admit) fail($sformatf("tag %0d refused", tag));
      done_tag[tag] = 1'b1;
      repeat (period - GATE_DELAY) @(posedge clk);
    end
  endtask

  task automatic idle_pulses(input int count);
    repeat (count) begin
      sector_pulse <= 1'b1;
      @(posedge clk);
      sector_pulse <= 1'b0;
      repeat (period - 1) @(posedge clk);
    end
  endtask

  // Sectors spaced wider than full rate. The deadline still falls on the
  // fourth pulse after the sector's own pulse, so it comes later in cycles.
  task automatic spacing_test();
    int want_pass;
    int want_round;
    if (period <= PERIOD) fail($sformatf("spacing %0d is not above full rate", period));
    $display("%0d: spacing %0d cycles", cycle, period);

    // A hard sector needs all three iterations and keeps them, easy ones follow
    plan_sector(0, 3, 1763, 4600, ST_OK, 3);
    for (int t = 1; t <= 3; t++) plan_sector(t, 1, 521, 4600, ST_OK, 1);

    // The second pass is longer than the first, so it starts before the
    // last period and runs past the deadline pulse
    plan_sector(4, 0, 1763, 4600, ST_DEADLINE, 2);
    plan[4].second_pass_cycles = 7000;
    plan[4].expect_abort = ABORT_PASS;
    plan[4].deadline_pulses = 3'd0;
    for (int t = 5; t <= 6; t++) plan_sector(t, 1, 521, 4600, ST_OK, 1);

    // First round outlasts the deadline
    plan_sector(7, 1, 30000, 4600, ST_DEADLINE, 0);
    plan[7].expect_abort = ABORT_ROUND;

    for (int t = 0; t <= 7; t++) make_sector(t, 48'h0000_0500_0000 + 48'(t));
    for (int t = 0; t <= 3; t++) sector(t, 1'b1);
    idle_pulses(5);
    wait_all(0, 3);
    if (rounds_run[0] != 3) fail($sformatf("hard sector ran %0d rounds", rounds_run[0]));

    // The hard sector's third pass must span its third pulse, or a deadline
    // counted one pulse early would go unnoticed
    if (det_start_cycle[0].size() != 2) begin
      fail($sformatf("hard sector made %0d passes", det_start_cycle[0].size()));
    end else begin
      int third_pulse;
      third_pulse = own_pulse_cycle[0] + 3 * int'(period);
      if (det_start_cycle[0][1] >= third_pulse ||
          det_start_cycle[0][1] + plan[0].pass_cycles <= third_pulse)
        fail($sformatf(
             "hard sector's third pass from %0d does not span its third pulse at %0d",
             det_start_cycle[0][1],
             third_pulse
             ));
      $display("%0d: hard sector pass 3 from %0d spans pulse 3 at %0d", cycle,
               det_start_cycle[0][1], third_pulse);
    end
    for (int t = 4; t <= 6; t++) sector(t, 1'b1);
    idle_pulses(5);
    wait_all(4, 6);
    sector(7, 1'b1);
    idle_pulses(5);
    wait_all(7, 7);

    want_pass  = 0;
    want_round = 0;
    for (int t = 0; t <= 7; t++) begin
      if (plan[t].expect_abort != ABORT_NONE && !deadline_seen[t])
        fail($sformatf("tag %0d completed before its deadline pulse", t));
      if (plan[t].expect_abort == ABORT_PASS) want_pass++;
      if (plan[t].expect_abort == ABORT_ROUND) want_round++;
    end
    if (det_aborts != want_pass || dec_aborts != want_round)
      fail($sformatf(
           "aborts: pass %0d, round %0d, expected %0d and %0d",
           det_aborts,
           dec_aborts,
           want_pass,
           want_round
           ));
    if (completions != admitted)
      fail($sformatf("%0d completions for %0d reads", completions, admitted));
    if (erasure_checks != completions)
      fail($sformatf(
           "%0d of %0d completions checked a non-zero erasure count", erasure_checks, completions));
    if (errors == 0) begin
      $display("PASS tb_kr_sched spacing %0d: %0d reads, %0d aborts, %0d cycles", period, admitted,
               det_aborts + dec_aborts, cycle);
    end else begin
      $error("FAIL tb_kr_sched spacing %0d: %0d errors", period, errors);
    end
  endtask

  // A job may take the global bank in its last period even when its pass
  // cannot lead to a decoded sector, and the cases below check that this costs
  // the other jobs nothing. Passes take 2,490 cycles and rounds 1,765, as at
  // the top level, and each job's first round is stretched to end about 200
  // cycles into a chosen period.
  localparam int BANK_PASS = 2490;
  localparam int BANK_ROUND = 1765;
  localparam int LONG_PERIOD = 6000;
  localparam int SHORT_PERIOD = 2000;

  function automatic int first_round_to(input int pulse_offset);
    return pulse_offset + 200 - (GATE_DELAY + RX_CYCLES + 3);
  endfunction

  task automatic bank_test();
    check_aborts = 1'b1;

    // Uneven spacing. H's whole pass comes first. A's last period is short and
    // follows a long one, so A's pass is aborted in mid-feed. B's last period
    // is a full one after the short one, and B's pass starts as soon as A's
    // feed has ended and leads to its second round well before its deadline.
    plan_sector(0, 2, 521, BANK_PASS, ST_OK, 2);
    plan_sector(1, 2, BANK_ROUND, BANK_PASS, ST_DEADLINE, 1);
    plan[1].first_round_cycles = first_round_to(2 * PERIOD + LONG_PERIOD);
    plan[1].expect_abort = ABORT_PASS;
    plan_sector(2, 2, BANK_ROUND, BANK_PASS, ST_OK, 2);
    plan[2].first_round_cycles = first_round_to(PERIOD + LONG_PERIOD + SHORT_PERIOD) + 100;
    for (int t = 0; t <= 2; t++) plan[t].global_iters = 2'd2;
    for (int t = 0; t <= 2; t++) make_sector(t, 48'h0000_0800_0000 + 48'(t));
    det_order.delete();
    for (int t = 0; t <= 2; t++) det_start_cycle[t].delete();
    for (int t = 0; t <= 2; t++) sector(t, 1'b1);
    period = LONG_PERIOD;
    idle_pulses(1);
    period = SHORT_PERIOD;
    idle_pulses(1);
    period = PERIOD;
    idle_pulses(4);
    wait_all(0, 2);
    if (det_order.size() != 3 || det_order[0] != 0 || det_order[1] != 1 || det_order[2] != 2)
      fail($sformatf("global bank order %p, expected H A B", det_order));
    $display("%0d: uneven spacing done, bank order %p", cycle, det_order);

    // C is two rounds from its end in its last period and takes the bank. D's
    // round ends during C's feed, and its pass follows C's feed and still
    // leads to its second round in time. C's second round runs into its
    // deadline.
    plan_sector(3, 0, 2500, BANK_PASS, ST_DEADLINE, 1);
    plan[3].first_round_cycles = first_round_to(3 * PERIOD);
    plan[3].expect_abort = ABORT_ROUND;
    plan_sector(4, 2, BANK_ROUND, BANK_PASS, ST_OK, 2);
    plan[4].first_round_cycles = first_round_to(2 * PERIOD) + 800;
    plan[4].global_iters = 2'd2;
    for (int t = 3; t <= 4; t++) make_sector(t, 48'h0000_0800_0100 + 48'(t));
    det_order.delete();
    for (int t = 3; t <= 4; t++) sector(t, 1'b1);
    idle_pulses(6);
    wait_all(3, 4);
    if (det_order.size() != 2 || det_order[0] != 3 || det_order[1] != 4)
      fail($sformatf("global bank order %p, expected C D", det_order));
    $display("%0d: two rounds from the end done, bank order %p", cycle, det_order);

    // E's pass ends in its last period while F's and G's long rounds hold both
    // decoders, G's having started during the pass. E waits for a decoder
    // until its deadline, and F and G decode.
    plan_sector(5, 2, BANK_ROUND, BANK_PASS, ST_DEADLINE, 1);
    plan[5].first_round_cycles = first_round_to(3 * PERIOD);
    plan[5].global_iters = 2'd2;
    plan_sector(6, 1, 9500, BANK_PASS, ST_OK, 1);
    plan_sector(7, 1, 5000, BANK_PASS, ST_OK, 1);
    for (int t = 5; t <= 7; t++) make_sector(t, 48'h0000_0800_0200 + 48'(t));
    det_order.delete();
    for (int t = 5; t <= 7; t++) sector(t, 1'b1);
    idle_pulses(6);
    wait_all(5, 7);
    if (det_order.size() != 1 || det_order[0] != 5)
      fail($sformatf("global bank order %p, expected E", det_order));
    if (round_start_cycle[7].size() != 1 || det_start_cycle[5].size() != 1 ||
        round_start_cycle[7][0] < det_start_cycle[5][0] ||
        round_start_cycle[7][0] > det_start_cycle[5][0] + BANK_PASS)
      fail("G's round did not start during E's pass");
    $display("%0d: both decoders busy done", cycle);

    if (completions != admitted)
      fail($sformatf("%0d completions for %0d reads", completions, admitted));
    if (erasure_checks != completions)
      fail($sformatf(
           "%0d of %0d completions checked a non-zero erasure count", erasure_checks, completions));
    if (order_checks < admitted) fail($sformatf("only %0d engine picks checked", order_checks));
    if (errors == 0) begin
      $display("PASS tb_kr_sched bank: %0d reads, %0d aborts, %0d cycles", admitted,
               det_aborts + dec_aborts, cycle);
    end else begin
      $error("FAIL tb_kr_sched bank: %0d errors", errors);
    end
  endtask

  // Two decoders: rounds in deadline order without preemption, one job on each
  // decoder, hard decisions of both decoders in the same cycles, an abort and
  // an export on each decoder
  // A's pass is long, and B and then C wait for the bank while it feeds.
  // C's deadline is nearer, so C's pass starts as soon as A's feed ends, while
  // A's pass still runs, and B's once C's feed ends.
  task automatic two_pass_test();
    int a_end;
    plan_sector(0, 2, 521, 12000, ST_OK, 2);
    plan_sector(1, 2, 521, 4600, ST_OK, 2);
    plan_sector(2, 2, 521, 4600, ST_OK, 2);
    plan[0].deadline_pulses = 3'd7;
    plan[1].deadline_pulses = 3'd7;
    plan[2].deadline_pulses = 3'd3;
    for (int t = 0; t <= 2; t++) make_sector(t, 48'h0000_0700_0000 + 48'(t));
    det_order.delete();
    for (int t = 0; t <= 2; t++) det_start_cycle[t].delete();
    for (int t = 0; t <= 2; t++) sector(t, 1'b1);
    idle_pulses(5);
    wait_all(0, 2);
    if (det_order.size() != 3 || det_order[0] != 0 || det_order[1] != 2 || det_order[2] != 1)
      fail($sformatf("global bank order %p, expected A C B", det_order));
    if (errors == 0) begin
      a_end = det_start_cycle[0][0] + plan[0].pass_cycles;
      if (det_start_cycle[2][0] >= a_end)
        fail($sformatf(
             "C's pass started at %0d, after A's ended at %0d", det_start_cycle[2][0], a_end));
      $display("%0d: two passes done, bank order %p, C from %0d, A ends %0d, B from %0d", cycle,
               det_order, det_start_cycle[2][0], a_end, det_start_cycle[1][0]);
    end
  endtask

  task automatic two_decoder_test();
    int start_2;
    int start_3;
    int aborts_before;

    // A and B hold both decoders with long first rounds. C and then D wait,
    // and D's deadline is nearer, so D takes the first decoder that ends its
    // round and C the next.
    plan_sector(0, 1, 16000, 4600, ST_OK, 1);
    plan_sector(1, 1, 16000, 4600, ST_OK, 1);
    plan_sector(2, 1, 521, 4600, ST_OK, 1);
    plan_sector(3, 1, 521, 4600, ST_OK, 1);
    plan[0].deadline_pulses = 3'd7;
    plan[1].deadline_pulses = 3'd7;
    plan[2].deadline_pulses = 3'd7;
    plan[3].deadline_pulses = 3'd3;
    for (int t = 0; t <= 3; t++) make_sector(t, 48'h0000_0600_0000 + 48'(t));
    aborts_before = dec_aborts;
    for (int t = 0; t <= 3; t++) sector(t, 1'b1);
    idle_pulses(4);
    wait_all(0, 3);
    for (int t = 0; t <= 3; t++) begin
      if (round_start_cycle[t].size() != 1 || round_end_cycle[t].size() != 1)
        fail($sformatf("tag %0d ran %0d rounds", t, round_start_cycle[t].size()));
    end
    if (errors == 0) begin
      if (round_start_decoder[0][0] == round_start_decoder[1][0] ||
          round_start_cycle[1][0] >= round_end_cycle[0][0])
        fail("A and B did not run on the two decoders at once");
      start_2 = round_start_cycle[2][0];
      start_3 = round_start_cycle[3][0];
      if (start_3 >= start_2) fail($sformatf("C started at %0d before D at %0d", start_2, start_3));
      if (start_3 < round_end_cycle[0][0])
        fail($sformatf("D started at %0d while A and B still ran", start_3));
      if (dec_aborts != aborts_before) fail("a round was aborted while D waited");
      $display("%0d: deadline order done, D from %0d, C from %0d, A ended %0d", cycle, start_3,
               start_2, round_end_cycle[0][0]);
    end

    // E's round is one sector period longer than F's, so both decoders give
    // hard decisions in the same cycles and bind two buffers at once
    plan_sector(4, 1, PERIOD + 521, 4600, ST_OK, 1);
    plan_sector(5, 1, 521, 4600, ST_OK, 1);
    for (int t = 4; t <= 5; t++) make_sector(t, 48'h0000_0600_0100 + 48'(t));
    hard_overlap = 0;
    sector(4, 1'b1);
    sector(5, 1'b1);
    idle_pulses(3);
    wait_all(4, 5);
    if (hard_overlap < int'(HD_BEATS) - 2)
      fail($sformatf("hard decisions of both decoders overlapped %0d cycles", hard_overlap));
    $display("%0d: both decoders gave hard decisions together for %0d cycles", cycle, hard_overlap);

    // G and H outlast their deadlines, one on each decoder. K then runs its
    // only round for longer than a deadline, past its load, and reserves no
    // pass, while J runs all its rounds and exports on the second decoder.
    plan_sector(6, 1, 30000, 4600, ST_DEADLINE, 0);
    plan_sector(7, 1, 30000, 4600, ST_DEADLINE, 0);
    for (int t = 6; t <= 7; t++) make_sector(t, 48'h0000_0600_0200 + 48'(t));
    sector(6, 1'b1);
    sector(7, 1'b1);
    idle_pulses(5);
    wait_all(6, 7);
    if (round_start_decoder[6].size() == 1 && round_start_decoder[7].size() == 1 &&
        round_start_decoder[6][0] == round_start_decoder[7][0])
      fail("G and H ran on the same decoder");
    plan_sector(8, 0, 30000, 4600, ST_DECODE_FAIL, 1);
    plan[8].global_iters = 2'd1;
    plan_sector(9, 3, 1763, 4600, ST_OK, 3);
    for (int t = 8; t <= 9; t++) make_sector(t, 48'h0000_0600_0300 + 48'(t));
    sector(8, 1'b1);
    sector(9, 1'b1);
    idle_pulses(5);
    wait_all(8, 9);

    for (int d = 0; d < DECODERS; d++) begin
      $display("decoder %0d: %0d rounds, %0d with export, %0d converged, %0d aborted", d,
               rounds_by_decoder[d], exports_by_decoder[d], hard_by_decoder[d], dec_aborts_by[d]);
      if (rounds_by_decoder[d] == 0 || exports_by_decoder[d] == 0 || hard_by_decoder[d] == 0 ||
          dec_aborts_by[d] == 0)
        fail($sformatf("decoder %0d missed a round, an export, hard decisions or an abort", d));
    end
  endtask

  task automatic wait_all(input int first, input int last);
    bit all;
    do begin
      @(posedge clk);
      all = 1'b1;
      for (int t = first; t <= last; t++) all &= done_tag[t];
    end while (!all || data_active || data_queue_tag.size() != 0);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    sector_pulse = 1'b0;
    seq_rx_start = 1'b0;
    seq_rx_cmd = '0;
    seq_rx_profile = '0;
    erasure_tag = 0;
    erasure_checks = 0;
    erasure_left = 0;
    first_cycle = -1;
    first_tag = 0;
    foreach (det_left[p]) det_left[p] = 0;
    det_feed_left = 0;
    det_next = 0;
    det_overlap_cycles = 0;
    stall_cpl = 0;
    completions = 0;
    admitted = 0;
    refused = 0;
    det_aborts = 0;
    dec_aborts = 0;
    aborts_while_streaming = 0;
    hard_overlap = 0;
    admit_count = 0;
    order_checks = 0;
    foreach (dec_aborts_by[d]) dec_aborts_by[d] = 0;
    foreach (rounds_by_decoder[d]) rounds_by_decoder[d] = 0;
    foreach (exports_by_decoder[d]) exports_by_decoder[d] = 0;
    foreach (hard_by_decoder[d]) hard_by_decoder[d] = 0;
    pulse_count = 0;
    last_pulse_cycle = 0;
    foreach (slot_tag[s]) slot_tag[s] = 0;
    foreach (deadline_pulse[t]) deadline_pulse[t] = -1;
    foreach (deadline_seen[t]) deadline_seen[t] = 1'b0;
    period = PERIOD;
    check_aborts = 1'b0;
    if ($value$plusargs("spacing=%d", period)) check_aborts = 1'b1;

    // Reference CRC against the zlib check value
    begin
      logic [7:0] text[PAYLOAD_BYTES];
      for (int i = 0; i < 9; i++) text[i] = 8'h31 + 8'(i);
      if (crc32_bytes(text, 9) != 32'hCBF4_3926) fail("reference CRC is wrong");
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    if (check_aborts) begin
      spacing_test();
      $finish;
    end
    if ($test$plusargs("bank")) begin
      bank_test();
      $finish;
    end

    // Output checks at full rate: good, bad CRC, wrong tag, lost, SM2, second round
    plan_sector(0, 1, 521, 4600, ST_OK, 1);
    plan_sector(1, 1, 521, 4600, ST_CRC_FAIL, 1);
    plan[1].bad_crc = 1'b1;
    plan_sector(2, 1, 521, 4600, ST_TAG_MISMATCH, 1);
    plan[2].bad_tag = 1'b1;
    plan_sector(3, 1, 521, 4600, ST_SYNC_LOST, 0);
    plan[3].mark = MARK_NONE;
    plan_sector(4, 1, 521, 4600, ST_OK, 1);
    plan[4].mark = MARK_SM2;
    plan[4].erasure_percent = 40;
    plan_sector(5, 2, 1763, 4600, ST_OK, 2);
    for (int t = 0; t <= 5; t++) make_sector(t, 48'h1234_0000_0000 + 48'(t * 977));
    for (int t = 0; t <= 5; t++) sector(t, 1'b1);
    idle_pulses(2);
    wait_all(0, 5);
    $display("%0d: output checks done", cycle);

    // Overload: A and B both fail their first two rounds, and a pass takes
    // about a sector period. B's first pass goes while A decodes its second
    // round, since the bank is never held for a job that does not wait for it.
    // When that pass's feed ends, A is in its last period and takes the bank
    // for a pass that its deadline aborts. B's second pass waits for that
    // pass's feed and is aborted too, so both end DEADLINE after two rounds.
    plan_sector(6, 3, 1763, 4600, ST_DEADLINE, 2);
    plan_sector(7, 3, 1763, 4600, ST_DEADLINE, 2);
    make_sector(6, 48'h0000_0000_0100);
    make_sector(7, 48'h0000_0000_0101);
    det_order.delete();
    sector(6, 1'b1);
    sector(7, 1'b1);
    idle_pulses(6);
    wait_all(6, 7);
    if (det_order.size() != 4 || det_order[0] != 6 || det_order[1] != 7 || det_order[2] != 6 ||
        det_order[3] != 7)
      fail($sformatf("global bank order %p, expected A B A B", det_order));
    $display("%0d: overload done, bank order %p", cycle, det_order);

    // Deadline: C's second pass is longer than its first, so it is aborted
    // while D to G stream; H's first round outlasts its deadline; J fails all
    // rounds
    plan_sector(8, 0, 1763, 4600, ST_DEADLINE, 2);
    plan[8].second_pass_cycles = 7000;
    for (int t = 9; t <= 12; t++) plan_sector(t, 1, 521, 4600, ST_OK, 1);
    plan_sector(13, 1, 30000, 4600, ST_DEADLINE, 0);
    for (int t = 8; t <= 13; t++) make_sector(t, 48'h0000_0200_0000 + 48'(t));
    for (int t = 8; t <= 12; t++) sector(t, 1'b1);
    idle_pulses(6);
    wait_all(8, 12);
    sector(13, 1'b1);
    idle_pulses(5);
    wait_all(13, 13);
    plan_sector(14, 0, 1763, 4600, ST_DECODE_FAIL, 3);
    make_sector(14, 48'h0000_0300_0000);
    sector(14, 1'b1);
    idle_pulses(5);
    wait_all(14, 14);
    $display("%0d: deadline done", cycle);

    // Admission: completions held, so result buffers run out
    stall_cpl = 1;
    for (int t = 0; t <= 7; t++) begin
      plan_sector(t, 1, 521, 4600, ST_OK, 1);
      make_sector(t, 48'h0000_0400_0000 + 48'(t));
    end
    for (int t = 0; t <= 5; t++) sector(t, 1'b1);
    sector(6, 1'b0);
    sector(7, 1'b0);
    stall_cpl = 0;
    idle_pulses(2);
    wait_all(0, 7);
    $display("%0d: admission done, %0d admitted, %0d refused", cycle, admitted, refused);

    // A's first pass ends after its third pulse and B waits for the bank
    // meanwhile. B's pass starts as soon as A's feed ends. A's second pass
    // follows B's feed in A's last period and is aborted at A's deadline, and
    // B converges in its second round.
    plan_sector(8, 3, 1763, 7200, ST_DEADLINE, 2);
    plan_sector(9, 2, 1763, 4600, ST_OK, 2);
    plan_sector(10, 1, 521, 4600, ST_OK, 1);
    for (int t = 8; t <= 10; t++) make_sector(t, 48'h0000_0500_0000 + 48'(t));
    det_order.delete();
    for (int t = 8; t <= 10; t++) sector(t, 1'b1);
    idle_pulses(6);
    wait_all(8, 10);
    if (det_order.size() != 3 || det_order[0] != 8 || det_order[1] != 9 || det_order[2] != 8)
      fail($sformatf("global bank order %p, expected A B A", det_order));
    $display("%0d: late pass done, bank order %p", cycle, det_order);

    two_decoder_test();
    two_pass_test();

    if (det_aborts == 0 || dec_aborts == 0 || aborts_while_streaming == 0)
      fail($sformatf(
           "aborts: pass %0d, decoder %0d, while streaming %0d",
           det_aborts,
           dec_aborts,
           aborts_while_streaming
           ));
    $display("%0d cycles with two global passes in flight", det_overlap_cycles);
    if (det_overlap_cycles == 0) fail("no two global passes were ever in flight");
    if (completions != admitted)
      fail($sformatf("%0d completions for %0d reads", completions, admitted));
    if (erasure_checks != completions)
      fail($sformatf(
           "%0d of %0d completions checked a non-zero erasure count", erasure_checks, completions));
    if (order_checks < admitted) fail($sformatf("only %0d engine picks checked", order_checks));
    if (errors == 0) begin
      $display("PASS tb_kr_sched: %0d reads, %0d completions, %0d refused, %0d aborts, %0d cycles",
               admitted, completions, refused, det_aborts + dec_aborts, cycle);
    end else begin
      $error("FAIL tb_kr_sched: %0d errors", errors);
    end
    $finish;
  end

endmodule
