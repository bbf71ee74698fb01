// Assertions for the interleave buffer
module kr_ilv_checker
  import kr_pkg::*;
  import kr_ilv_pkg::*;
#(
    parameter  int unsigned DEC_CPC     = 2,
    parameter  int unsigned RX_ENTRIES  = 4,
    parameter  int unsigned TRANSPOSERS = 3,
    parameter  int unsigned CLIENTS     = 7,
    localparam int unsigned RX_INDEX_W  = $clog2(RX_ENTRIES)
) (
    input logic                                                               clk,
    input logic                                                               rst_n,
    input logic                                                               sched_ilv_rx_start,
    input logic [       SLOT_W-1:0]                                           sched_ilv_rx_slot,
    input logic                                                               ilv_sched_rx_done,
    input logic                                                               sched_ilv_gdet_start,
    input logic [       SLOT_W-1:0]                                           sched_ilv_gdet_slot,
    input logic                                                               ilv_sched_gdet_ready,
    input logic [GLOBAL_PASSES-1:0]                                           gdet_owns,
    input logic [GLOBAL_PASSES-1:0][         SLOT_W-1:0]                      gdet_slot,
    input logic [     DECODERS-1:0][         SLOT_W-1:0]                      sched_ilv_ldpc_slot,
    input logic [     DECODERS-1:0]                                           ldpc_ilv_load_req,
    input logic [     DECODERS-1:0]                                           ldpc_ilv_export_valid,
    input logic [     DECODERS-1:0]                                           sched_ilv_ldpc_export,
    input logic [     DECODERS-1:0]                                           ilv_ldpc_load_valid,
    input logic                                                               sync_ilv_valid,
    input logic                                                               sync_ilv_ready,
    input logic [     STREAM_W-1:0]                                           sync_ilv_index,
    input logic [FRAMED_BEAT_W-1:0]                                           framed_beat,
    input logic [   RX_ENTRIES-1:0][         SLOT_W-1:0]                      rx_slot,
    input logic [     RX_INDEX_W:0]                                           rx_first,
    input logic [     RX_INDEX_W:0]                                           rx_next,
    input logic                                                               fe_eq_valid,
    input logic                                                               fe_eq_first,
    input logic [SAMPLE_WORD_W-1:0]                                           write_word,
    input logic [       SLOT_W-1:0]                                           write_slot,
    input logic                                                               writer_bank_pair,
    input logic                                                               reader_issue,
    input logic                                                               reader_same_slot,
    input logic                                                               writer_en,
    input logic                                                               map_read,
    input logic [       SLOT_W-1:0]                                           map_read_slot,
    input logic [    MAP_BANKS-1:0][     MAP_ADDR_W-1:0]                      map_read_addr_early,
    input logic                                                               reader_bank_pair,
    input logic [        SLOTS-1:0]                                           sample_read,
    input logic [        SLOTS-1:0]                                           wide_read,
    input logic [        SLOTS-1:0]                                           sample_write,
    input logic [      CLIENTS-1:0][          SLOTS-1:0][      LLR_BANKS-1:0] llr_request,
    input logic [  TRANSPOSERS-1:0][         HALVES-1:0][TRANSPOSE_BANKS-1:0] transpose_media_hit,
    input logic [  TRANSPOSERS-1:0][TRANSPOSE_BANKS-1:0]                      transpose_word_en,
    input logic [  TRANSPOSERS-1:0]                                           transpose_word_half
);

  // Assertions sample the reset that the design uses asynchronously
  // verilator lint_off SYNCASYNCNET

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned LOAD_BEATS = CODE_CIRCS / DEC_CPC;
  localparam int unsigned OWNERS_MAX = RX_ENTRIES + GLOBAL_PASSES + DECODERS;
  localparam int unsigned OWNER_COUNT_W = $clog2(OWNERS_MAX + 1);

  logic [DECODERS-1:0] ldpc_uses;
  logic [SLOTS-1:0] ldpc_owned;
  logic [RX_ENTRIES-1:0] rx_open;
  logic [SLOTS-1:0] rx_owned;
  logic [SLOTS-1:0][OWNER_COUNT_W-1:0] slot_owners;
  logic [SLOTS-1:0] gdet_owned;

  always_comb begin
    gdet_owned = '0;
    for (int p = 0; p < int'(GLOBAL_PASSES); p++) begin
      if (gdet_owns[p]) begin
        gdet_owned[gdet_slot[p]] = 1'b1;
      end
    end
  end

  function automatic logic [CLIENTS-1:0] llr_request_of(int slot, int bank);
    logic [CLIENTS-1:0] clients;
    for (int c = 0; c < int'(CLIENTS); c++) begin
      clients[c] = llr_request[c][slot][bank];
    end
    return clients;
  endfunction

  // Slots of open receptions
  always_comb begin
    rx_owned = '0;
    for (int e = 0; e < int'(RX_ENTRIES); e++) begin
      rx_open[e] = {1'b0, RX_INDEX_W'(RX_INDEX_W'(e) - rx_first[RX_INDEX_W-1:0])} <
          (RX_INDEX_W + 1)'(rx_next - rx_first);
      if (rx_open[e]) begin
        rx_owned[rx_slot[e]] = 1'b1;
      end
    end
  end

  // A decoder counts as an owner while it loads or exports
  always_comb begin
    ldpc_owned = '0;
    for (int d = 0; d < int'(DECODERS); d++) begin
      ldpc_uses[d] = ldpc_ilv_load_req[d] || (ldpc_ilv_export_valid[d] && sched_ilv_ldpc_export[d]);
      if (ldpc_uses[d]) begin
        ldpc_owned[sched_ilv_ldpc_slot[d]] = 1'b1;
      end
    end
  end

  // Owners of each slot: every open reception, the global pass and the decoders
  always_comb begin
    slot_owners = '0;
    for (int e = 0; e < int'(RX_ENTRIES); e++) begin
      if (rx_open[e]) begin
        slot_owners[rx_slot[e]] += 1'b1;
      end
    end
    for (int p = 0; p < int'(GLOBAL_PASSES); p++) begin
      if (gdet_owns[p]) begin
        slot_owners[gdet_slot[p]] += 1'b1;
      end
    end
    for (int d = 0; d < int'(DECODERS); d++) begin
      if (ldpc_uses[d]) begin
        slot_owners[sched_ilv_ldpc_slot[d]] += 1'b1;
      end
    end
  end

  for (genvar s = 0; s < int'(SLOTS); s++) begin : g_slot
    one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) slot_owners[s] <= OWNER_COUNT_W'(1))
    else $error("slot %0d has %0d owners", s, $sampled(slot_owners[s]));
  end

  // One owner per slot
  rx_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_ilv_rx_start |-> !rx_owned[sched_ilv_rx_slot] &&
      !gdet_owned[sched_ilv_rx_slot] && !ldpc_owned[sched_ilv_rx_slot]);

  gdet_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_ilv_gdet_start |-> !rx_owned[sched_ilv_gdet_slot] &&
      !ldpc_owned[sched_ilv_gdet_slot] && !gdet_owned[sched_ilv_gdet_slot]);

  for (genvar d = 0; d < int'(DECODERS); d++) begin : g_decoder
    ldpc_not_rx :
    assert property (@(posedge clk) disable iff (!rst_n)
        ldpc_uses[d] |-> !rx_owned[sched_ilv_ldpc_slot[d]] &&
        !gdet_owned[sched_ilv_ldpc_slot[d]]);
  end

  // Two decoders never name one slot while both are active
  for (genvar d = 1; d < int'(DECODERS); d++) begin : g_decoder_pair
    for (genvar e = 0; e < d; e++) begin : g_other
      decoders_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          (ldpc_uses[d] && ldpc_uses[e]) |-> (sched_ilv_ldpc_slot[d] != sched_ilv_ldpc_slot[e]));
    end
  end

  for (genvar p = 0; p < int'(GLOBAL_PASSES); p++) begin : g_pass
    gdet_not_rx :
    assert property (@(posedge clk) disable iff (!rst_n) gdet_owns[p] |-> !rx_owned[gdet_slot[p]]);
  end

  gdet_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_ilv_gdet_start |-> ilv_sched_gdet_ready);

  // Two passes in flight never name one slot
  gdet_passes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gdet_owns == '1) |-> (gdet_slot[0] != gdet_slot[GLOBAL_PASSES-1]));

  // Framed beats in index order
  framed_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sync_ilv_valid && sync_ilv_ready) |->
      (sync_ilv_index == {framed_beat, LANE_W'(0)}));

  // The inline reader never shares a bank with the writer
  reader_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reader_issue && reader_same_slot && writer_en) |-> (writer_bank_pair != reader_bank_pair));

  // Slot banks. At most one client asks for an LLR bank in a cycle, which
  // also covers the global pass's reads and writes of one slot at 24 lanes.
  for (genvar s = 0; s < int'(SLOTS); s++) begin : g_slot_bank
    for (genvar k = 0; k < int'(LLR_BANKS); k++) begin : g_llr
      llr_bank :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(llr_request_of(s, k)))
      else $error("slot %0d LLR bank %0d: clients %b", s, k, $sampled(llr_request_of(s, k)));
    end

    sample_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        wide_read[s] |-> !sample_read[s] && !sample_write[s]);
  end

  // The two sides of a transposer never meet in a bank, because the media
  // side would win it and the word access would be lost
  for (genvar t = 0; t < int'(TRANSPOSERS); t++) begin : g_transpose
    for (genvar h = 0; h < int'(HALVES); h++) begin : g_half
      transpose_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
          (transpose_word_half[t] == 1'(h)) |->
          ((transpose_media_hit[t][h] & transpose_word_en[t]) == '0))
      else
        $error(
            "transposer %0d: both sides in half %0d, banks %b",
            t,
            h,
            $sampled(
                transpose_media_hit[t][h] & transpose_word_en[t]
            )
        );
    end
  end

  // A load sends no more than its beats
  for (genvar d = 0; d < int'(DECODERS); d++) begin : g_load
    logic [CIRC_W:0] load_beats_q;
    logic load_req_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        load_beats_q <= '0;
        load_req_q   <= 1'b0;
      end else begin
        load_req_q <= ldpc_ilv_load_req[d];
        if (ldpc_ilv_load_req[d] && !load_req_q) begin
          load_beats_q <= '0;
        end else if (ilv_ldpc_load_valid[d]) begin
          load_beats_q <= load_beats_q + 1'b1;
        end
      end
    end

    load_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        ilv_ldpc_load_valid[d] |-> (load_beats_q < (CIRC_W + 1)'(LOAD_BEATS)));
  end

  // Records. A record is the SAMPLE_WORDS valid words from the front end's
  // mark, written from word 0 on into the slot of the newest start.
  logic [SAMPLE_WORD_W-1:0] record_left_q;
  logic [SLOT_W-1:0] start_slot_q;
  logic [SLOT_W-1:0] record_slot_q;
  logic record_word;
  logic [SAMPLE_WORD_W-1:0] record_index;

  assign record_word  = fe_eq_valid && (fe_eq_first || (record_left_q != '0));
  assign record_index = fe_eq_first ? '0 : SAMPLE_WORD_W'(SAMPLE_WORDS - record_left_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_left_q <= '0;
      start_slot_q  <= '0;
      record_slot_q <= '0;
    end else begin
      if (sched_ilv_rx_start) begin
        start_slot_q <= sched_ilv_rx_slot;
      end
      if (fe_eq_first) begin
        record_left_q <= SAMPLE_WORD_W'(SAMPLE_WORDS - 1);
        record_slot_q <= start_slot_q;
      end else if (fe_eq_valid && (record_left_q != '0)) begin
        record_left_q <= record_left_q - 1'b1;
      end
    end
  end

  first_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_eq_first |-> fe_eq_valid && (rx_next != rx_first));

  record_written :
  assert property (@(posedge clk) disable iff (!rst_n) record_word |-> writer_en);

  only_record_written :
  assert property (@(posedge clk) disable iff (!rst_n) writer_en |-> record_word);

  record_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_en |-> (write_word == record_index) &&
      (write_slot == (fe_eq_first ? start_slot_q : record_slot_q)))
  else $error("record word written to another word or slot");

  // A map word is written MAP_WRITE_DELAY cycles after its samples, so a
  // framed beat must not read the flags of a word that came since then
  localparam int unsigned MAP_WRITE_DELAY = 2;

  logic [MAP_WRITE_DELAY-1:0] past_write_q;
  logic [MAP_WRITE_DELAY-1:0][SLOT_W-1:0] past_slot_q;
  logic [MAP_WRITE_DELAY-1:0][SAMPLE_WORD_W-1:0] past_word_q;
  logic [MAP_WRITE_DELAY:0] recent_write;
  logic [MAP_WRITE_DELAY:0][SLOT_W-1:0] recent_slot;
  logic [MAP_WRITE_DELAY:0][SAMPLE_WORD_W-1:0] recent_word;
  logic [MAP_BANKS-1:0][MAP_ADDR_W-1:0] map_read_addr_q;

  assign recent_write = {past_write_q, writer_en};
  assign recent_slot  = {past_slot_q, write_slot};
  assign recent_word  = {past_word_q, write_word};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_write_q <= '0;
    end else begin
      past_write_q <= recent_write[MAP_WRITE_DELAY-1:0];
    end
  end

  always_ff @(posedge clk) begin
    past_slot_q     <= recent_slot[MAP_WRITE_DELAY-1:0];
    past_word_q     <= recent_word[MAP_WRITE_DELAY-1:0];
    map_read_addr_q <= map_read_addr_early;
  end

  for (genvar d = 0; d <= int'(MAP_WRITE_DELAY); d++) begin : g_map_write
    map_after_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        (map_read && recent_write[d] && (recent_slot[d] == map_read_slot)) |->
        (recent_word[d] != {map_read_addr_q[0], 1'b0}) &&
        (recent_word[d] != {map_read_addr_q[1], 1'b1}))
    else
      $error(
          "framed beat reads the map word of sample word %0d before it is written",
          $sampled(
              recent_word[d]
          )
      );
  end

  rx_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) ilv_sched_rx_done |-> (rx_owned != '0));

  // verilator lint_on SYNCASYNCNET

endmodule
