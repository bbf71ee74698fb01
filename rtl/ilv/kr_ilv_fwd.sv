// Forward transposer: media-order LLR beats in, whole LLR words out.
// A beat is accepted when the halves of its lanes take its group, passes a
// two-stage pipe where the caller's erasure flags zero lanes, and is written on
// the media side. A full half is drained at one circulant per cycle, with an
// idle cycle on the shortened circulant, and becomes free for group g + 2.
// With LOCKED set a drain starts only in a cycle that puts circulant 0 on
// FIRST_PHASE, so the word writes keep to a fixed circulant parity.
module kr_ilv_fwd
  import kr_pkg::*;
  import kr_code_pkg::*;
  import kr_ilv_pkg::*;
#(
    parameter int unsigned LLR_W       = 6,
    parameter int unsigned MEDIA_LANES = LANES,
    parameter bit          LOCKED      = 1'b0,
    parameter bit          FIRST_PHASE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic cycle_phase,

    // media-order beats
    input  logic                                     in_valid,
    output logic                                     in_ready,
    input  logic        [    GROUP_W-1:0]            in_group,
    input  logic signed [    LOCAL_W-1:0]            in_local,
    input  logic        [MEDIA_LANES-1:0]            in_mask,
    input  logic                                     in_straddle,
    input  logic                                     in_complete,
    input  logic        [MEDIA_LANES-1:0][LLR_W-1:0] in_llr,
    input  logic        [MEDIA_LANES-1:0]            in_erase_s1,

    // words
    output logic                                 word_valid,
    output logic [        CIRC_W-1:0]            word_circ,
    output logic [       BLOCK_W-1:0]            word_block,
    output logic                                 word_last,
    output logic [LLR_WORD_LANES-1:0][LLR_W-1:0] word_llr,
    output logic                                 idle
);

  localparam logic [CIRC_W-1:0] LAST_CIRC = CIRC_W'(CODE_CIRCS - 1);
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(GROUPS - 1);

  // Half state
  logic [HALVES-1:0][GROUP_W-1:0] half_group_q;
  logic [HALVES-1:0] half_full_q;

  // Media pipe
  logic valid_s1_q, valid_s2_q;
  logic half_s1_q;
  logic half_s2_q;
  logic signed [LOCAL_W-1:0] local_s1_q, local_s2_q;
  logic [MEDIA_LANES-1:0] mask_s1_q, mask_s2_q;
  logic [MEDIA_LANES-1:0][LLR_W-1:0] llr_s1_q, llr_s2_q;
  logic complete_s1_q, complete_s2_q;

  logic in_take;
  logic half_now;
  logic half_next;

  assign half_now = in_group[0];
  assign half_next = !in_group[0];
  assign in_ready = rst_n && (half_group_q[half_now] == in_group) && !half_full_q[half_now] &&
      (!in_straddle || ((half_group_q[half_next] == GROUP_W'(in_group + 1'b1)) &&
      !half_full_q[half_next]));
  assign in_take = in_valid && in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
    end else begin
      valid_s1_q <= in_take;
      valid_s2_q <= valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      half_s1_q     <= in_group[0];
      local_s1_q    <= in_local;
      mask_s1_q     <= in_mask;
      llr_s1_q      <= in_llr;
      complete_s1_q <= in_complete;
    end
    if (valid_s1_q) begin
      half_s2_q     <= half_s1_q;
      local_s2_q    <= local_s1_q;
      mask_s2_q     <= mask_s1_q;
      complete_s2_q <= complete_s1_q;
      for (int i = 0; i < MEDIA_LANES; i++) begin
        llr_s2_q[i] <= in_erase_s1[i] ? '0 : llr_s1_q[i];
      end
    end
  end

  // Drain
  logic drain_active_q;
  logic [CIRC_W-1:0] drain_circ_q;
  logic [CIRC_W-1:0] drain_column_q;
  logic [GROUP_W-1:0] drain_group_q;
  logic drain_half;
  logic drain_start;
  logic drain_issue;
  logic drain_end;

  assign drain_half = drain_group_q[0];
  assign drain_start = !drain_active_q && half_full_q[drain_half] &&
      (half_group_q[drain_half] == drain_group_q) && (!LOCKED || (cycle_phase != FIRST_PHASE));
  assign drain_issue = drain_active_q && (drain_circ_q != CIRC_W'(SHORT_CIRC));
  assign drain_end = drain_active_q && (drain_circ_q == LAST_CIRC);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_active_q <= 1'b0;
      drain_circ_q   <= '0;
      drain_column_q <= '0;
      drain_group_q  <= '0;
    end else begin
      if (drain_start) begin
        drain_active_q <= 1'b1;
        drain_circ_q   <= '0;
        drain_column_q <= '0;
      end else if (drain_active_q) begin
        if (drain_end) begin
          drain_active_q <= 1'b0;
          drain_group_q  <= drain_group_q + 1'b1;
        end else begin
          drain_circ_q <= drain_circ_q + 1'b1;
          if (drain_circ_q != CIRC_W'(SHORT_CIRC - 1)) begin
            drain_column_q <= drain_column_q + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_group_q <= {GROUP_W'(1), GROUP_W'(0)};
      half_full_q  <= '0;
    end else begin
      if (valid_s2_q && complete_s2_q) begin
        half_full_q[half_s2_q] <= 1'b1;
      end
      if (drain_end) begin
        half_full_q[drain_half]  <= 1'b0;
        half_group_q[drain_half] <= half_group_q[drain_half] + GROUP_W'(2);
      end
    end
  end

  // Storage
  logic [LLR_WORD_LANES-1:0][LLR_W-1:0] word_rdata;
  logic [MEDIA_LANES-1:0][LLR_W-1:0] media_rdata_unused;

  kr_ilv_transpose #(
      .LLR_W      (LLR_W),
      .MEDIA_LANES(MEDIA_LANES)
  ) u_transpose (
      .clk        (clk),
      .rst_n      (rst_n),
      .media_en   (valid_s2_q),
      .media_we   (1'b1),
      .media_half (half_s2_q),
      .media_open ({HALVES{valid_s2_q}}),
      .media_local(local_s2_q),
      .media_mask (mask_s2_q),
      .media_wdata(llr_s2_q),
      .media_rdata(media_rdata_unused),
      .word_en    (drain_issue),
      .word_we    (1'b0),
      .word_half  (drain_half),
      .word_column(drain_column_q),
      .word_wdata ('0),
      .word_rdata (word_rdata)
  );

  // Words leave with their circulant and group, which travel beside the read
  logic [TRANSPOSE_LATENCY-1:0] read_q;
  logic [TRANSPOSE_LATENCY-1:0][CIRC_W-1:0] read_circ_q;
  logic [TRANSPOSE_LATENCY-1:0][GROUP_W-1:0] read_group_q;
  logic read_done;
  logic [CIRC_W-1:0] read_circ;
  logic [GROUP_W-1:0] read_group;

  assign read_done  = read_q[TRANSPOSE_LATENCY-1];
  assign read_circ  = read_circ_q[TRANSPOSE_LATENCY-1];
  assign read_group = read_group_q[TRANSPOSE_LATENCY-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q     <= '0;
      word_valid <= 1'b0;
    end else begin
      read_q     <= {read_q[TRANSPOSE_LATENCY-2:0], drain_issue};
      word_valid <= read_done;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_issue) begin
      read_circ_q[0]  <= drain_circ_q;
      read_group_q[0] <= drain_group_q;
    end
    for (int stage = 1; stage < int'(TRANSPOSE_LATENCY); stage++) begin
      if (read_q[stage-1]) begin
        read_circ_q[stage]  <= read_circ_q[stage-1];
        read_group_q[stage] <= read_group_q[stage-1];
      end
    end
    if (read_done) begin
      word_circ  <= read_circ;
      word_block <= read_group + ILV_SKEW[read_circ];
      word_last  <= (read_circ == LAST_CIRC) && (read_group == LAST_GROUP);
      word_llr   <= word_rdata;
    end
  end

  assign idle = !valid_s1_q && !valid_s2_q && !drain_active_q && !half_full_q[0] &&
      !half_full_q[1] && (read_q == '0) && !word_valid;

endmodule
