// Result-buffer reader: walks a buffer in 128-bit pieces, three per RAM word,
// and descrambles each piece from the sector's seed. The RAM read data stays
// put between reads, so a word is read once and its three pieces are sliced
// from it. A four-entry queue at the output absorbs a stalled consumer, and a
// piece is issued only when the queue has room for everything in flight.
module kr_sched_read
  import kr_pkg::*;
#(
    parameter int unsigned PIECES = 256,
    parameter int unsigned WORDS  = 86
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     start,
    input  logic [       LFSR_W-1:0] seed,
    output logic                     busy,
    // RAM of the buffer being read
    output logic                     ram_en,
    output logic [$clog2(WORDS)-1:0] ram_addr,
    input  logic [     3*AXIS_W-1:0] ram_rdata,
    // descrambled pieces
    output logic                     piece_valid,
    input  logic                     piece_ready,
    output logic [       AXIS_W-1:0] piece_data,
    output logic                     piece_last
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned INDEX_W = $clog2(PIECES);
  localparam int unsigned WORD_W = $clog2(WORDS);

  typedef struct packed {
    logic [AXIS_W-1:0] data;
    logic              last;
  } piece_t;

  // Slice stage
  logic                 slice_valid_q;
  logic   [        1:0] slice_phase_q;
  logic   [ AXIS_W-1:0] slice_mask_q;
  logic                 slice_last_q;
  piece_t               slice_piece;

  // Issue
  logic                 active_q;
  logic   [INDEX_W-1:0] issue_index_q;
  logic   [ WORD_W-1:0] issue_word_q;
  logic   [        1:0] issue_phase_q;
  logic   [ LFSR_W-1:0] lfsr_q;
  logic   [ AXIS_W-1:0] mask;
  logic   [ LFSR_W-1:0] lfsr_next;
  logic   [        2:0] queue_count_q;
  logic                 issue;
  logic                 issue_last;

  kr_sched_descramble u_descramble (
      .state     (lfsr_q),
      .mask      (mask),
      .state_next(lfsr_next)
  );

  assign issue_last = (issue_index_q == INDEX_W'(PIECES - 1));
  assign issue = active_q && (32'(queue_count_q) + 32'(slice_valid_q) < DEPTH);
  assign ram_en = issue && (issue_phase_q == 2'd0);
  assign ram_addr = issue_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= 1'b0;
      issue_index_q <= '0;
      issue_word_q  <= '0;
      issue_phase_q <= '0;
      lfsr_q        <= '0;
    end else if (start) begin
      active_q      <= 1'b1;
      issue_index_q <= '0;
      issue_word_q  <= '0;
      issue_phase_q <= '0;
      lfsr_q        <= seed;
    end else if (issue) begin
      lfsr_q        <= lfsr_next;
      issue_index_q <= issue_index_q + INDEX_W'(1);
      if (issue_last) begin
        active_q <= 1'b0;
      end
      if (issue_phase_q == 2'd2) begin
        issue_phase_q <= 2'd0;
        issue_word_q  <= issue_word_q + WORD_W'(1);
      end else begin
        issue_phase_q <= issue_phase_q + 2'd1;
      end
    end
  end

  // Slice and descramble

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_valid_q <= 1'b0;
    end else begin
      slice_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      slice_phase_q <= issue_phase_q;
      slice_mask_q  <= mask;
      slice_last_q  <= issue_last;
    end
  end

  // Phase 3 never occurs and reads the first piece, so no read leaves the word
  logic [AXIS_W-1:0] slice_word;

  always_comb begin
    unique case (slice_phase_q)
      2'd1: slice_word = ram_rdata[AXIS_W+:AXIS_W];
      2'd2: slice_word = ram_rdata[2*AXIS_W+:AXIS_W];
      default: slice_word = ram_rdata[0+:AXIS_W];
    endcase
    slice_piece.data = slice_word ^ slice_mask_q;
    slice_piece.last = slice_last_q;
  end

  // Output queue
  piece_t [DEPTH-1:0] queue_q;
  logic [1:0] write_pointer_q;
  logic [1:0] read_pointer_q;
  logic pop;

  assign piece_valid = (queue_count_q != 3'd0);
  assign pop = piece_valid && piece_ready;
  assign piece_data = queue_q[read_pointer_q].data;
  assign piece_last = queue_q[read_pointer_q].last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      queue_count_q   <= '0;
    end else begin
      if (slice_valid_q) begin
        write_pointer_q <= write_pointer_q + 2'd1;
      end
      if (pop) begin
        read_pointer_q <= read_pointer_q + 2'd1;
      end
      queue_count_q <= queue_count_q + 3'(slice_valid_q) - 3'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (slice_valid_q) begin
      queue_q[write_pointer_q] <= slice_piece;
    end
  end

  assign busy = active_q || slice_valid_q || piece_valid;

endmodule
