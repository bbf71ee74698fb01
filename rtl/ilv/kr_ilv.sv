// Interleave buffer: four sector slots with samples in stream order and LLRs
// in circulant words. The front end writes the receiving slot, the inline bank
// reads it behind the writer, and framed LLRs pass erasure injection and a
// forward transposer into the words. Each of the two decoders loads and
// exports whole circulants of its own slot, and a global pass rewrites the
// words through two transposers at 24 lanes a cycle.
module kr_ilv
  import kr_pkg::*;
  import kr_ilv_pkg::*;
#(
    parameter int unsigned LLR_W   = 6,
    parameter int unsigned DEC_CPC = 2
) (
    input  logic                                                              clk,
    input  logic                                                              rst_n,
    // slot ownership from the scheduler
    input  logic                                                              sched_ilv_rx_start,
    input  logic  [        SLOT_W-1:0]                                        sched_ilv_rx_slot,
    input  logic                                                              sched_ilv_gdet_start,
    input  logic  [        SLOT_W-1:0]                                        sched_ilv_gdet_slot,
    input  logic  [ GLOBAL_PASSES-1:0]                                        sched_ilv_gdet_abort,
    input  logic  [      DECODERS-1:0][ SLOT_W-1:0]                           sched_ilv_ldpc_slot,
    input  logic  [      DECODERS-1:0]                                        sched_ilv_ldpc_export,
    output logic                                                              ilv_sched_rx_done,
    output logic                                                              ilv_sched_gdet_ready,
    output logic  [ GLOBAL_PASSES-1:0]                                        ilv_sched_gdet_done,
    // equalized samples from the front end
    input  logic                                                              fe_eq_valid,
    input  logic                                                              fe_eq_first,
    input  logic  [         LANES-1:0][   EQ_W-1:0]                           fe_eq_sample,
    input  logic  [         LANES-1:0]                                        fe_eq_erasure,
    // inline detector bank
    output logic                                                              ilv_idet_valid,
    input  logic                                                              ilv_idet_ready,
    output logic                                                              ilv_idet_start,
    output logic  [DETECTOR_LANES-1:0][   EQ_W-1:0]                           ilv_idet_sample,
    output logic  [DETECTOR_LANES-1:0]                                        ilv_idet_erasure,
    // framed LLRs in media order
    input  logic                                                              sync_ilv_valid,
    output logic                                                              sync_ilv_ready,
    input  logic  [         LANES-1:0][  LLR_W-1:0]                           sync_ilv_llr,
    // verilator lint_off UNUSEDSIGNAL
    // The index only feeds the checker, the unit counts beats itself
    input  logic  [      STREAM_W-1:0]                                        sync_ilv_index,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                              sync_ilv_frame_valid,
    input  mark_e                                                             sync_ilv_frame_mark,
    input  logic  [      STREAM_W-1:0]                                        sync_ilv_frame_start,
    // global detector bank
    output logic                                                              ilv_gdet_valid,
    input  logic                                                              ilv_gdet_ready,
    output logic                                                              ilv_gdet_start,
    output logic  [  GLOBAL_LANES-1:0][   EQ_W-1:0]                           ilv_gdet_sample,
    output logic  [  GLOBAL_LANES-1:0]                                        ilv_gdet_erasure,
    output logic  [  GLOBAL_LANES-1:0][  LLR_W-1:0]                           ilv_gdet_apriori,
    input  logic                                                              gdet_ilv_valid,
    output logic                                                              gdet_ilv_ready,
    input  logic  [  GLOBAL_LANES-1:0][  LLR_W-1:0]                           gdet_ilv_llr,
    // decoder loads and exports
    input  logic  [      DECODERS-1:0]                                        ldpc_ilv_load_req,
    output logic  [      DECODERS-1:0]                                        ilv_ldpc_load_valid,
    output logic  [      DECODERS-1:0][ CIRC_W-1:0]                           ilv_ldpc_load_circ,
    output logic  [      DECODERS-1:0][DEC_CPC-1:0][CIRC_BITS-1:0][LLR_W-1:0] ilv_ldpc_load_llr,
    input  logic  [      DECODERS-1:0]                                        ldpc_ilv_export_valid,
    output logic  [      DECODERS-1:0]                                        ilv_ldpc_export_ready,
    input  logic  [      DECODERS-1:0][ CIRC_W-1:0]                           ldpc_ilv_export_circ,
    input  logic  [      DECODERS-1:0][DEC_CPC-1:0][CIRC_BITS-1:0][LLR_W-1:0] ldpc_ilv_export_llr
);

  localparam int unsigned RX_ENTRIES = 4;
  localparam int unsigned RX_INDEX_W = $clog2(RX_ENTRIES);
  localparam int unsigned READ_FIFO_DEPTH = 4;
  localparam int unsigned READ_PTR_W = $clog2(READ_FIFO_DEPTH);
  localparam int unsigned READ_COUNT_W = $clog2(READ_FIFO_DEPTH + 1);

  typedef logic [LLR_WORD_LANES-1:0][LLR_W-1:0] llr_word_t;
  // Reception queue pointers carry a wrap bit above the entry index
  typedef logic [RX_INDEX_W:0] rx_pointer_t;
  typedef struct packed {
    logic                                        first;
    logic [DETECTOR_LANES-1:0][EQ_W-1:0] sample;
    logic [DETECTOR_LANES-1:0]                   erasure;
  } read_beat_t;

  // Erasure map reads of a framed beat whose flags start in word w. Words w
  // and w + 1 lie at address (w + 1) / 2 of bank 0 and w / 2 of bank 1.
  typedef struct packed {
    logic [MAP_BANKS-1:0][MAP_ADDR_W-1:0] addr;
    logic                                 odd;
  } map_read_t;

  function automatic map_read_t map_read_of(input logic [SAMPLE_WORD_W-1:0] word);
    map_read_t read;
    read.addr[0] = MAP_ADDR_W'((word + 1'b1) >> 1);
    read.addr[1] = MAP_ADDR_W'(word >> 1);
    read.odd     = word[0];
    return read;
  endfunction

  // The reads of a beat that starts a given number of words later
  function automatic map_read_t map_read_after(input map_read_t read, input int unsigned words);
    map_read_t later;
    if (words[0] == 1'b0) begin
      later.addr[0] = read.addr[0] + MAP_ADDR_W'(words >> 1);
      later.addr[1] = read.addr[1] + MAP_ADDR_W'(words >> 1);
      later.odd     = read.odd;
    end else begin
      later.addr[0] = read.addr[1] + MAP_ADDR_W'((words + 1) >> 1);
      later.addr[1] = read.addr[0] + MAP_ADDR_W'(words >> 1);
      later.odd     = !read.odd;
    end
    return later;
  endfunction

  // Cycle parity, which keeps the global pass's slot reads and writes apart
  logic cycle_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_phase_q <= 1'b0;
    end else begin
      cycle_phase_q <= !cycle_phase_q;
    end
  end

  // Slot memories
  logic [SLOTS-1:0] slot_sample_write_en;
  logic [SLOTS-1:0] slot_sample_read_en;
  logic [SLOTS-1:0][DETECTOR_LANES-1:0][EQ_W-1:0] slot_sample_read_sample;
  logic [SLOTS-1:0][DETECTOR_LANES-1:0] slot_sample_read_erasure;
  logic [SLOTS-1:0] slot_wide_read_en;
  logic [SLOTS-1:0][GLOBAL_LANES-1:0][EQ_W-1:0] slot_wide_read_sample;
  logic [SLOTS-1:0][GLOBAL_LANES-1:0] slot_wide_read_erasure;
  logic [SLOTS-1:0] slot_map_read_en;
  logic [SLOTS-1:0][MAP_BANKS-1:0][LANES-1:0] slot_map_read_data;
  logic [SLOTS-1:0][LLR_BANKS-1:0] slot_llr_en;
  logic [SLOTS-1:0][LLR_BANKS-1:0] slot_llr_we;
  logic [SLOTS-1:0][LLR_BANKS-1:0][LLR_ADDR_W-1:0] slot_llr_addr;
  llr_word_t [SLOTS-1:0][LLR_BANKS-1:0] slot_llr_wdata;
  llr_word_t [SLOTS-1:0][LLR_BANKS-1:0] slot_llr_rdata;
  logic [SAMPLE_WORD_W-1:0] writer_word_q;
  logic [SAMPLE_WORD_W-1:0] write_word;
  logic [SAMPLE_PAIR_W-1:0] reader_pair_q;
  logic [SAMPLE_WORD_W-1:0] gdet_sample_word;
  logic [MAP_BANKS-1:0][MAP_ADDR_W-1:0] map_read_addr_early;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    kr_ilv_slot #(
        .LLR_W(LLR_W)
    ) u_slot (
        .clk                 (clk),
        .rst_n               (rst_n),
        .sample_write_en     (slot_sample_write_en[s]),
        .sample_write_word   (write_word),
        .sample_write_sample (fe_eq_sample),
        .sample_write_erasure(fe_eq_erasure),
        .sample_read_en      (slot_sample_read_en[s]),
        .sample_read_pair    (reader_pair_q),
        .sample_read_sample  (slot_sample_read_sample[s]),
        .sample_read_erasure (slot_sample_read_erasure[s]),
        .wide_read_en        (slot_wide_read_en[s]),
        .wide_read_word      (gdet_sample_word),
        .wide_read_sample    (slot_wide_read_sample[s]),
        .wide_read_erasure   (slot_wide_read_erasure[s]),
        .map_read_en         (slot_map_read_en[s]),
        .map_read_addr_early (map_read_addr_early),
        .map_read_data       (slot_map_read_data[s]),
        .llr_en              (slot_llr_en[s]),
        .llr_we              (slot_llr_we[s]),
        .llr_addr            (slot_llr_addr[s]),
        .llr_wdata           (slot_llr_wdata[s]),
        .llr_rdata           (slot_llr_rdata[s])
    );
  end

  // Reception queue
  logic [RX_ENTRIES-1:0][SLOT_W-1:0] rx_slot_q;
  logic [RX_ENTRIES-1:0] rx_lost_q;
  logic [RX_ENTRIES-1:0][STREAM_W-1:0] rx_data_start_q;
  logic [SLOTS-1:0][STREAM_W-1:0] slot_data_start_q;
  rx_pointer_t push_q, writer_q, reader_q, decide_q, frame_q, llr_q;
  logic [SLOT_W-1:0] reader_slot;
  logic [SLOT_W-1:0] frame_slot;
  logic [SLOT_W-1:0] llr_slot;
  logic reader_active;
  logic frame_decided;
  logic frame_lost;
  logic llr_active;
  logic llr_decided;
  logic llr_lost;
  logic frame_take;

  assign reader_slot = rx_slot_q[reader_q[RX_INDEX_W-1:0]];
  assign frame_slot = rx_slot_q[frame_q[RX_INDEX_W-1:0]];
  assign llr_slot = rx_slot_q[llr_q[RX_INDEX_W-1:0]];
  assign reader_active = (reader_q != push_q);
  assign llr_active = (llr_q != push_q);
  assign llr_decided = llr_active && (llr_q != decide_q);
  assign llr_lost = rx_lost_q[llr_q[RX_INDEX_W-1:0]];
  assign frame_decided = (frame_q != push_q) && (frame_q != decide_q);
  assign frame_lost = rx_lost_q[frame_q[RX_INDEX_W-1:0]];
  assign frame_take = sync_ilv_frame_valid && (decide_q != push_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_slot_q         <= '0;
      rx_lost_q         <= '0;
      rx_data_start_q   <= '0;
      slot_data_start_q <= '0;
      push_q            <= '0;
      decide_q          <= '0;
    end else begin
      if (sched_ilv_rx_start) begin
        rx_slot_q[push_q[RX_INDEX_W-1:0]] <= sched_ilv_rx_slot;
        push_q <= push_q + 1'b1;
      end
      if (frame_take) begin
        rx_lost_q[decide_q[RX_INDEX_W-1:0]] <= (sync_ilv_frame_mark == MARK_NONE);
        rx_data_start_q[decide_q[RX_INDEX_W-1:0]] <= sync_ilv_frame_start;
        slot_data_start_q[rx_slot_q[decide_q[RX_INDEX_W-1:0]]] <= sync_ilv_frame_start;
        decide_q <= decide_q + 1'b1;
      end
    end
  end

  // Sample writer. A record begins at the front end's first-word mark, in
  // word 0 of the newest reception, so the words of an earlier gate that are
  // still in flight at a start are never written. A mark that finds the last
  // record unfinished, after a read gate shorter than the record, leaves the
  // rest of that record unwritten.
  logic write_en;
  logic writer_open_q;
  rx_pointer_t write_entry;
  logic [SLOT_W-1:0] write_slot;

  assign write_en = fe_eq_valid && (fe_eq_first || writer_open_q);
  assign write_entry = fe_eq_first ? push_q - 1'b1 : writer_q;
  assign write_word = fe_eq_first ? '0 : writer_word_q;
  assign write_slot = rx_slot_q[write_entry[RX_INDEX_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_word_q <= '0;
      writer_q      <= '0;
      writer_open_q <= 1'b0;
    end else if (write_en) begin
      if (write_word == SAMPLE_WORD_W'(SAMPLE_WORDS - 1)) begin
        writer_word_q <= '0;
        writer_q      <= write_entry + 1'b1;
        writer_open_q <= 1'b0;
      end else begin
        writer_word_q <= write_word + 1'b1;
        writer_q      <= write_entry;
        writer_open_q <= 1'b1;
      end
    end
  end

  // Inline reader
  logic reader_available;
  logic reader_conflict;
  logic reader_issue;
  logic reader_issue_q;
  logic [SLOT_W-1:0] reader_slot_q;
  logic reader_first_q;
  read_beat_t read_fifo_q[READ_FIFO_DEPTH];
  logic [READ_PTR_W-1:0] read_head_q;
  logic [READ_PTR_W-1:0] read_tail_q;
  logic [READ_COUNT_W-1:0] read_count_q;
  logic read_pop;

  assign reader_available = (reader_q != writer_q) ||
      (writer_word_q >= {reader_pair_q, 1'b1} + 1'b1);
  assign reader_conflict = write_en && (write_slot == reader_slot) &&
      (write_word[1] == reader_pair_q[0]);
  assign reader_issue = reader_active && reader_available && !reader_conflict &&
      ((read_count_q + READ_COUNT_W'(reader_issue_q)) < READ_COUNT_W'(READ_FIFO_DEPTH));
  assign read_pop = ilv_idet_valid && ilv_idet_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_pair_q  <= '0;
      reader_q       <= '0;
      reader_issue_q <= 1'b0;
      read_head_q    <= '0;
      read_tail_q    <= '0;
      read_count_q   <= '0;
    end else begin
      reader_issue_q <= reader_issue;
      if (reader_issue) begin
        if (reader_pair_q == SAMPLE_PAIR_W'(SAMPLE_PAIRS - 1)) begin
          reader_pair_q <= '0;
          reader_q      <= reader_q + 1'b1;
        end else begin
          reader_pair_q <= reader_pair_q + 1'b1;
        end
      end
      read_count_q <= read_count_q + READ_COUNT_W'(reader_issue_q) - READ_COUNT_W'(read_pop);
      if (reader_issue_q) begin
        read_tail_q <= read_tail_q + 1'b1;
      end
      if (read_pop) begin
        read_head_q <= read_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reader_issue) begin
      reader_slot_q  <= reader_slot;
      reader_first_q <= (reader_pair_q == '0);
    end
    if (reader_issue_q) begin
      read_fifo_q[read_tail_q] <= '{
          first: reader_first_q,
          sample : slot_sample_read_sample[reader_slot_q],
          erasure: slot_sample_read_erasure[reader_slot_q]
      };
    end
  end

  assign ilv_idet_valid   = (read_count_q != '0);
  assign ilv_idet_start   = read_fifo_q[read_head_q].first;
  assign ilv_idet_sample  = read_fifo_q[read_head_q].sample;
  assign ilv_idet_erasure = read_fifo_q[read_head_q].erasure;

  // Framed LLRs with erasure injection
  logic [FRAMED_BEAT_W-1:0] framed_beat_q;
  logic [FRAMED_BEAT_W-1:0] framed_beat_step;
  map_read_t map_read_q;
  map_read_t map_read_next_q;
  logic [SAMPLE_WORD_W-1:0] map_start_word;
  map_read_t map_read_first;
  map_read_t map_read_second;
  map_read_t map_read_now;
  map_read_t map_read_then;
  map_read_t map_read_step;
  logic [GROUP_W-1:0] framed_group_q;
  logic signed [LOCAL_W-1:0] framed_local_q;
  logic frame_decided_q;
  logic frame_advance;
  logic framed_open;
  logic framed_take;
  logic rx_fwd_ready;
  logic [LANE_W-1:0] framed_shift_q;
  logic map_odd_q;
  logic [SLOT_W-1:0] map_slot_q;
  logic [MAP_BANKS-1:0][LANES-1:0] map_data;
  logic [LANES-1:0] framed_erase_s1;
  logic rx_word_valid;
  logic [CIRC_W-1:0] rx_word_circ;
  logic [BLOCK_W-1:0] rx_word_block;
  logic rx_word_last;
  llr_word_t rx_word_llr;
  logic rx_fwd_idle_unused;
  logic rx_done_framed;
  logic rx_done_lost;

  // Framed beats run one sector ahead of the word writes, so the next sector
  // enters the transposer while the last group of the previous one drains
  assign framed_open = frame_decided_q && !frame_lost;
  assign sync_ilv_ready = framed_open && rx_fwd_ready;
  assign framed_take = sync_ilv_valid && sync_ilv_ready;
  assign frame_advance = frame_decided &&
      (frame_lost || (framed_take && (framed_beat_q == FRAMED_BEAT_W'(FRAMED_BEATS - 1))));

  // The erasure map takes the addresses of the next framed beat a cycle
  // ahead of its take, so the take may only pick between two finished
  // addresses. Those of beat 0 come from the data start, and those of later
  // beats from registers that each take moves on. A sector therefore opens
  // for framed beats one cycle after its decision and after the previous
  // sector's last beat, when its data start is in place.
  assign framed_beat_step = framed_beat_q + 1'b1;
  assign map_start_word = SAMPLE_WORD_W'(rx_data_start_q[frame_q[RX_INDEX_W-1:0]] >> LANE_W);
  assign map_read_first = map_read_of(map_start_word);
  assign map_read_second = map_read_after(map_read_first, 1);
  assign map_read_now = (framed_beat_q == '0) ? map_read_first : map_read_q;
  assign map_read_then = (framed_beat_q == '0) ? map_read_second : map_read_next_q;

  // Block 1 starts past SM2, four words after the last beat of block 0
  always_comb begin
    if (framed_beat_q == FRAMED_BEAT_W'(BLOCK0_BEATS - 2)) begin
      map_read_step = map_read_after(map_read_then, 1 + MARK_BITS / LANES);
    end else begin
      map_read_step = map_read_after(map_read_then, 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_decided_q <= 1'b0;
    end else begin
      frame_decided_q <= frame_decided && !frame_advance;
    end
  end

  assign map_read_addr_early = framed_take ? map_read_then.addr : map_read_now.addr;

  always_ff @(posedge clk) begin
    if (framed_take) begin
      map_read_q      <= map_read_then;
      map_read_next_q <= map_read_step;
      framed_shift_q  <= rx_data_start_q[frame_q[RX_INDEX_W-1:0]][LANE_W-1:0];
      map_odd_q       <= map_read_now.odd;
      map_slot_q      <= frame_slot;
    end
  end

  // Flags of the beat's two words, the lower word first
  assign map_data = slot_map_read_data[map_slot_q];
  assign framed_erase_s1 = LANES'((map_odd_q ? {map_data[0], map_data[1]} :
      {map_data[1], map_data[0]}) >> framed_shift_q);

  kr_ilv_fwd #(
      .LLR_W      (LLR_W),
      .MEDIA_LANES(LANES)
  ) u_rx_fwd (
      .clk        (clk),
      .rst_n      (rst_n),
      .cycle_phase(cycle_phase_q),
      .in_valid   (sync_ilv_valid && framed_open),
      .in_ready   (rx_fwd_ready),
      .in_group   (framed_group_q),
      .in_local   (framed_local_q),
      .in_mask    ('1),
      .in_straddle(1'b0),
      .in_complete(framed_local_q == LOCAL_W'(GROUP_ENTRIES - LANES)),
      .in_llr     (sync_ilv_llr),
      .in_erase_s1(framed_erase_s1),
      .word_valid (rx_word_valid),
      .word_circ  (rx_word_circ),
      .word_block (rx_word_block),
      .word_last  (rx_word_last),
      .word_llr   (rx_word_llr),
      .idle       (rx_fwd_idle_unused)
  );

  assign rx_done_framed = rx_word_valid && rx_word_last;
  assign rx_done_lost = llr_decided && llr_lost && (reader_q != llr_q);
  assign ilv_sched_rx_done = rx_done_framed || rx_done_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      framed_beat_q  <= '0;
      framed_group_q <= '0;
      framed_local_q <= '0;
      frame_q        <= '0;
      llr_q          <= '0;
    end else begin
      if (framed_take) begin
        framed_beat_q <= framed_beat_step;
        if (framed_local_q == LOCAL_W'(GROUP_ENTRIES - LANES)) begin
          framed_local_q <= '0;
          framed_group_q <= framed_group_q + 1'b1;
        end else begin
          framed_local_q <= framed_local_q + LOCAL_W'(LANES);
        end
      end
      if (frame_advance) begin
        framed_beat_q  <= '0;
        framed_group_q <= '0;
        framed_local_q <= '0;
        frame_q        <= frame_q + 1'b1;
      end
      if (ilv_sched_rx_done) begin
        llr_q <= llr_q + 1'b1;
      end
    end
  end

  // Decoder loads and exports, one engine per decoder. A decoder reads its
  // slot only while its load request is high and writes it only on an
  // accepted export beat.
  localparam int unsigned LOAD_BEATS = CODE_CIRCS / DEC_CPC;

  logic [DECODERS-1:0] load_issue;
  logic [DECODERS-1:0][CIRC_W-1:0] load_circ;
  logic [DECODERS-1:0] export_write_q;
  logic [DECODERS-1:0][CIRC_W-1:0] export_circ_q;
  logic [DECODERS-1:0][DEC_CPC-1:0][CIRC_BITS-1:0][LLR_W-1:0] export_llr_q;

  for (genvar d = 0; d < DECODERS; d++) begin : g_decoder
    logic [CIRC_W-1:0] load_count_q;
    logic load_issue_q;
    logic load_valid_q;
    logic [CIRC_W-1:0] load_circ_q;
    logic [SLOT_W-1:0] load_slot_q;

    assign load_issue[d] = ldpc_ilv_load_req[d] && (load_count_q < CIRC_W'(LOAD_BEATS));
    assign load_circ[d]  = (DEC_CPC == 2) ? {load_count_q[CIRC_W-2:0], 1'b0} : load_count_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        load_count_q <= '0;
        load_issue_q <= 1'b0;
        load_valid_q <= 1'b0;
      end else begin
        load_issue_q <= load_issue[d];
        load_valid_q <= load_issue_q && ldpc_ilv_load_req[d];
        if (!ldpc_ilv_load_req[d]) begin
          load_count_q <= '0;
        end else if (load_issue[d]) begin
          load_count_q <= load_count_q + 1'b1;
        end
      end
    end

    // An aborted round drops its request at any cycle, and the decoder takes
    // no beat outside it, so beats still in flight are dropped with the request
    assign ilv_ldpc_load_valid[d] = load_valid_q && ldpc_ilv_load_req[d];

    always_ff @(posedge clk) begin
      if (load_issue[d]) begin
        load_circ_q <= load_circ[d];
        load_slot_q <= sched_ilv_ldpc_slot[d];
      end
      if (load_issue_q) begin
        ilv_ldpc_load_circ[d] <= load_circ_q;
        for (int e = 0; e < DEC_CPC; e++) begin
          for (int b = 0; b < LLR_BLOCKS; b++) begin
            logic [LLR_BANK_W-1:0] bank;
            bank = word_bank(load_circ_q ^ CIRC_W'(e), BLOCK_W'(b));
            for (int i = 0; i < LLR_WORD_LANES; i++) begin
              ilv_ldpc_load_llr[d][e][LLR_WORD_LANES*b+i] <= slot_llr_rdata[load_slot_q][bank][i];
            end
          end
        end
      end
    end

    // Export, written the cycle after it is accepted. A last round has
    // already given its slot away, so its beats are taken and dropped.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        export_write_q[d]        <= 1'b0;
        ilv_ldpc_export_ready[d] <= 1'b0;
      end else begin
        ilv_ldpc_export_ready[d] <= 1'b1;
        export_write_q[d] <= ldpc_ilv_export_valid[d] && ilv_ldpc_export_ready[d] &&
            sched_ilv_ldpc_export[d];
      end
    end

    always_ff @(posedge clk) begin
      if (ldpc_ilv_export_valid[d] && ilv_ldpc_export_ready[d]) begin
        export_circ_q[d] <= ldpc_ilv_export_circ[d];
        export_llr_q[d]  <= ldpc_ilv_export_llr[d];
      end
    end
  end

  // Global pass. The read side works for the newest pass and the write side
  // for the oldest, each on the slot of its own context.
  logic [GLOBAL_PASSES-1:0] gdet_owns;
  logic [GLOBAL_PASSES-1:0][SLOT_W-1:0] gdet_pass_slot_q;
  logic [GLOBAL_PASS_W-1:0] gdet_start_pass;
  logic [GLOBAL_PASS_W-1:0] gdet_read_pass;
  logic [GLOBAL_PASS_W-1:0] gdet_write_pass;
  logic [SLOT_W-1:0] gdet_slot_q;
  logic [SLOT_W-1:0] gdet_write_slot;
  logic gdet_read_owns;
  logic gdet_sample_req;
  logic gdet_word_read_req;
  logic [CIRC_W-1:0] gdet_word_read_circ;
  logic [BLOCK_W-1:0] gdet_word_read_block;
  llr_word_t gdet_word_read_data_q;
  logic [LLR_BANK_W-1:0] gdet_read_bank_q;
  logic gdet_word_write_valid;
  logic [CIRC_W-1:0] gdet_word_write_circ;
  logic [BLOCK_W-1:0] gdet_word_write_block;
  llr_word_t gdet_word_write_llr;
  logic gdet_start;

  assign gdet_start = sched_ilv_gdet_start && ilv_sched_gdet_ready;
  assign gdet_write_slot = gdet_pass_slot_q[gdet_write_pass];
  assign gdet_read_owns = gdet_owns[gdet_read_pass];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gdet_slot_q      <= '0;
      gdet_pass_slot_q <= '0;
    end else if (gdet_start) begin
      gdet_slot_q                       <= sched_ilv_gdet_slot;
      gdet_pass_slot_q[gdet_start_pass] <= sched_ilv_gdet_slot;
    end
  end

  always_ff @(posedge clk) begin
    gdet_read_bank_q      <= word_bank(gdet_word_read_circ, gdet_word_read_block);
    gdet_word_read_data_q <= slot_llr_rdata[gdet_slot_q][gdet_read_bank_q];
  end

  kr_ilv_gdet #(
      .LLR_W(LLR_W)
  ) u_gdet (
      .clk             (clk),
      .rst_n           (rst_n),
      .cycle_phase     (cycle_phase_q),
      .start           (gdet_start),
      .abort           (sched_ilv_gdet_abort),
      .data_start      (slot_data_start_q[sched_ilv_gdet_slot]),
      .ready           (ilv_sched_gdet_ready),
      .start_pass      (gdet_start_pass),
      .owns_slot       (gdet_owns),
      .done            (ilv_sched_gdet_done),
      .read_pass       (gdet_read_pass),
      .write_pass      (gdet_write_pass),
      .sample_req      (gdet_sample_req),
      .sample_word     (gdet_sample_word),
      .sample_data     (slot_wide_read_sample[gdet_slot_q]),
      .sample_erasure  (slot_wide_read_erasure[gdet_slot_q]),
      .word_read_req   (gdet_word_read_req),
      .word_read_circ  (gdet_word_read_circ),
      .word_read_block (gdet_word_read_block),
      .word_read_data  (gdet_word_read_data_q),
      .word_write_valid(gdet_word_write_valid),
      .word_write_circ (gdet_word_write_circ),
      .word_write_block(gdet_word_write_block),
      .word_write_llr  (gdet_word_write_llr),
      .ilv_gdet_valid  (ilv_gdet_valid),
      .ilv_gdet_ready  (ilv_gdet_ready),
      .ilv_gdet_start  (ilv_gdet_start),
      .ilv_gdet_sample (ilv_gdet_sample),
      .ilv_gdet_erasure(ilv_gdet_erasure),
      .ilv_gdet_apriori(ilv_gdet_apriori),
      .gdet_ilv_valid  (gdet_ilv_valid),
      .gdet_ilv_ready  (gdet_ilv_ready),
      .gdet_ilv_llr    (gdet_ilv_llr)
  );

  // Sample and map ports. The writer and the inline reader share a slot only
  // on different bank pairs, and a global pass reads a slot with neither.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_sample_write_en[s] = write_en && (write_slot == SLOT_W'(s));
      slot_sample_read_en[s] = reader_issue && (reader_slot == SLOT_W'(s));
      slot_wide_read_en[s] = gdet_sample_req && (gdet_slot_q == SLOT_W'(s));
      slot_map_read_en[s] = framed_take && (frame_slot == SLOT_W'(s));
    end
  end

  // LLR bank requests of every client. A slot has one owner, so at most one
  // client asks for a bank. The global pass keeps its reads and writes on
  // different circulant parities, which matters only when both sides work for
  // one pass.
  localparam int unsigned CLIENT_RX = 0;
  localparam int unsigned CLIENT_PASS_READ = 1;
  localparam int unsigned CLIENT_PASS_WRITE = 2;
  localparam int unsigned CLIENT_LOAD = 3;
  localparam int unsigned CLIENT_EXPORT = CLIENT_LOAD + DECODERS;
  localparam int unsigned CLIENTS = CLIENT_EXPORT + DECODERS;

  logic [CLIENTS-1:0][SLOTS-1:0][LLR_BANKS-1:0] llr_request;

  always_comb begin
    llr_request = '0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int k = 0; k < LLR_BANKS; k++) begin
        llr_request[CLIENT_RX][s][k] = rx_word_valid && (llr_slot == SLOT_W'(s)) &&
            (word_bank(rx_word_circ, rx_word_block) == LLR_BANK_W'(k));
        llr_request[CLIENT_PASS_READ][s][k] = gdet_word_read_req && gdet_read_owns &&
            (gdet_slot_q == SLOT_W'(s)) &&
            (word_bank(gdet_word_read_circ, gdet_word_read_block) == LLR_BANK_W'(k));
        llr_request[CLIENT_PASS_WRITE][s][k] = gdet_word_write_valid &&
            (gdet_write_slot == SLOT_W'(s)) &&
            (word_bank(gdet_word_write_circ, gdet_word_write_block) == LLR_BANK_W'(k));
        for (int d = 0; d < DECODERS; d++) begin
          llr_request[CLIENT_LOAD+d][s][k] = load_issue[d] &&
              (sched_ilv_ldpc_slot[d] == SLOT_W'(s)) &&
              ((DEC_CPC == 2) || (1'(k) == load_circ[d][0]));
          llr_request[CLIENT_EXPORT+d][s][k] = export_write_q[d] &&
              (sched_ilv_ldpc_slot[d] == SLOT_W'(s)) &&
              ((DEC_CPC == 2) || (1'(k) == export_circ_q[d][0]));
        end
      end
    end
  end

  // LLR ports, each bank routed to the client that asks for it
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int k = 0; k < LLR_BANKS; k++) begin
        slot_llr_en[s][k]    = 1'b0;
        slot_llr_we[s][k]    = 1'b0;
        slot_llr_addr[s][k]  = '0;
        slot_llr_wdata[s][k] = '0;
        if (llr_request[CLIENT_RX][s][k]) begin
          slot_llr_en[s][k]    = 1'b1;
          slot_llr_we[s][k]    = 1'b1;
          slot_llr_addr[s][k]  = word_address(rx_word_circ);
          slot_llr_wdata[s][k] = rx_word_llr;
        end else if (llr_request[CLIENT_PASS_READ][s][k]) begin
          slot_llr_en[s][k]   = 1'b1;
          slot_llr_addr[s][k] = word_address(gdet_word_read_circ);
        end else if (llr_request[CLIENT_PASS_WRITE][s][k]) begin
          slot_llr_en[s][k]    = 1'b1;
          slot_llr_we[s][k]    = 1'b1;
          slot_llr_addr[s][k]  = word_address(gdet_word_write_circ);
          slot_llr_wdata[s][k] = gdet_word_write_llr;
        end
        for (int d = 0; d < DECODERS; d++) begin
          if (llr_request[CLIENT_LOAD+d][s][k]) begin
            slot_llr_en[s][k]   = 1'b1;
            slot_llr_addr[s][k] = word_address(load_circ[d]);
          end
          if (llr_request[CLIENT_EXPORT+d][s][k]) begin
            slot_llr_en[s][k]   = 1'b1;
            slot_llr_we[s][k]   = 1'b1;
            slot_llr_addr[s][k] = word_address(export_circ_q[d]);
            for (int i = 0; i < LLR_WORD_LANES; i++) begin
              slot_llr_wdata[s][k][i] = export_llr_q[d][(DEC_CPC==2)?32'(1'(k)^export_circ_q[d][0]):0]
                  [LLR_WORD_LANES*(k/2)+i];
            end
          end
        end
      end
    end
  end

endmodule
