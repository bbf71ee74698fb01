// Sector intake: CRC, tag, scrambling and packing of the payload into circulant words.
// Three 128-bit beats make two 192-bit circulants, so even circulants close on the
// second beat of a triple and odd ones on the third. After the 256th beat we push one
// more pseudo-beat holding the CRC and the tag, which closes circulant 170. It follows
// the last beat two cycles later, once the CRC has taken that beat in.
module kr_wrf_fill
  import kr_pkg::*;
#(
    parameter int unsigned ADDR_W = 7
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // sector input
    input  logic                     hdr_valid,
    output logic                     hdr_ready,
    input  wrf_hdr_t                 hdr,
    input  logic                     data_valid,
    output logic                     data_ready,
    input  logic     [   AXIS_W-1:0] data,
    input  logic                     data_last,
    input  logic                     data_bad,
    // buffer handshake with the allocator
    input  logic                     buffer_free,
    output logic                     fill_claim,
    output logic                     fill_discard,
    output logic                     fill_done,
    // codeword buffer write port
    output logic                     wr_en,
    output logic                     wr_odd,
    output logic     [   ADDR_W-1:0] wr_addr,
    output logic     [CIRC_BITS-1:0] wr_data
);

  localparam int unsigned BEAT_W = $clog2(USER_BEATS);
  localparam int unsigned TAIL_W = AXIS_W - CRC_W - TAG_W;
  localparam int unsigned SPLIT = CIRC_BITS - AXIS_W;

  typedef enum logic [1:0] {
    FILL_IDLE,
    FILL_RECEIVE,
    FILL_TAIL
  } fill_state_e;

  typedef enum logic [1:0] {
    PACK_LOW,
    PACK_EVEN,
    PACK_ODD
  } pack_phase_e;

  fill_state_e state_q;
  logic live_q;
  logic [BEAT_W-1:0] beat_count_q;
  logic bad_seen_q;
  logic [TAG_W-1:0] tag_q;

  logic hdr_take;
  logic beat_take;
  logic beat_end;
  logic beat_drop;

  // stage 1: CRC and scrambler
  logic s1_valid_q;
  logic s1_final_q;
  logic s1_final_delay_q;
  logic s1_tail_q;
  logic [AXIS_W-1:0] s1_beat_q;
  logic [AXIS_W-1:0] s1_payload;
  logic [AXIS_W-1:0] s1_mask;
  logic [CRC_W-1:0] crc_value;

  // stage 2: packing
  logic s2_valid_q;
  logic s2_tail_q;
  logic [AXIS_W-1:0] s2_scrambled_q;
  pack_phase_e phase_q;
  logic [AXIS_W-1:0] low_q;
  logic [CIRC_BITS-AXIS_W-1:0] high_q;
  logic [ADDR_W-1:0] pair_q;

  // stage 3: write request
  logic wr_tail_q;

  // Handshakes
  assign hdr_ready = live_q && (state_q == FILL_IDLE) && buffer_free;
  assign data_ready = (state_q == FILL_RECEIVE);
  assign hdr_take = hdr_valid && hdr_ready;
  assign beat_take = data_valid && data_ready;

  // A sector ends on its 256th beat or on an early last. It is dropped when any beat was
  // marked bad or it came short.
  assign beat_end = beat_take && (data_last || (beat_count_q == BEAT_W'(USER_BEATS - 1)));
  assign beat_drop = beat_end && (data_bad || bad_seen_q ||
                                  (beat_count_q != BEAT_W'(USER_BEATS - 1)));

  assign fill_claim = hdr_take;
  assign fill_discard = beat_drop;

  // Intake control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q       <= 1'b0;
      state_q      <= FILL_IDLE;
      beat_count_q <= '0;
      bad_seen_q   <= 1'b0;
      tag_q        <= '0;
    end else begin
      live_q <= 1'b1;
      unique case (state_q)
        FILL_IDLE: begin
          if (hdr_take) begin
            state_q      <= FILL_RECEIVE;
            beat_count_q <= '0;
            bad_seen_q   <= 1'b0;
            tag_q        <= hdr.lba_tag;
          end
        end
        FILL_RECEIVE: begin
          if (beat_take) begin
            beat_count_q <= beat_count_q + 1'b1;
            bad_seen_q   <= bad_seen_q || data_bad;
            if (beat_drop) state_q <= FILL_IDLE;
            else if (beat_end) state_q <= FILL_TAIL;
          end
        end
        FILL_TAIL: begin
          if (fill_done) state_q <= FILL_IDLE;
        end
        default: state_q <= FILL_IDLE;
      endcase
    end
  end

  // Stage 1 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q       <= 1'b0;
      s1_final_q       <= 1'b0;
      s1_final_delay_q <= 1'b0;
      s1_tail_q        <= 1'b0;
    end else begin
      s1_valid_q       <= (beat_take && !beat_drop) || s1_final_delay_q;
      s1_final_q       <= beat_end && !beat_drop;
      s1_final_delay_q <= s1_final_q;
      s1_tail_q        <= s1_final_delay_q;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) s1_beat_q <= data;
  end

  kr_wrf_crc u_crc (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (hdr_take),
      .update(s1_valid_q && !s1_tail_q),
      .data  (s1_beat_q),
      .crc   (crc_value)
  );

  kr_wrf_scramble u_scramble (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (hdr_take),
      .seed   (hdr.seed),
      .advance(s1_valid_q),
      .mask   (s1_mask)
  );

  // The tail carries the CRC and the tag, both least significant byte first
  assign s1_payload = s1_tail_q ? {TAIL_W'(0), tag_q, crc_value} : s1_beat_q;

  // Stage 2 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_tail_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q && !beat_drop;
      s2_tail_q  <= s1_tail_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) s2_scrambled_q <= s1_payload ^ s1_mask;
  end

  // Packing into circulant words
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q   <= PACK_LOW;
      pair_q    <= '0;
      wr_en     <= 1'b0;
      wr_odd    <= 1'b0;
      wr_addr   <= '0;
      wr_tail_q <= 1'b0;
    end else begin
      wr_en     <= 1'b0;
      wr_tail_q <= 1'b0;
      if (hdr_take || beat_drop) begin
        phase_q <= PACK_LOW;
        pair_q  <= '0;
      end else if (s2_valid_q) begin
        unique case (phase_q)
          PACK_LOW: begin
            phase_q <= PACK_EVEN;
          end
          PACK_EVEN: begin
            phase_q   <= PACK_ODD;
            wr_en     <= 1'b1;
            wr_odd    <= 1'b0;
            wr_addr   <= pair_q;
            wr_tail_q <= s2_tail_q;
          end
          PACK_ODD: begin
            phase_q <= PACK_LOW;
            pair_q  <= pair_q + 1'b1;
            wr_en   <= 1'b1;
            wr_odd  <= 1'b1;
            wr_addr <= pair_q;
          end
          default: phase_q <= PACK_LOW;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      unique case (phase_q)
        PACK_LOW: low_q <= s2_scrambled_q;
        PACK_EVEN: begin
          high_q  <= s2_scrambled_q[AXIS_W-1:SPLIT];
          wr_data <= {s2_scrambled_q[SPLIT-1:0], low_q};
        end
        PACK_ODD: wr_data <= {s2_scrambled_q, high_q};
        default:  ;
      endcase
    end
  end

  assign fill_done = wr_en && wr_tail_q;

endmodule
