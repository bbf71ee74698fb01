// Reverse transposer: LLR words in, media-order LLRs out.
// The fill reads the words of groups 0 to 7 in order into the free half,
// walking circulants 0 to 195 at one per cycle with an idle cycle on the
// shortened circulant, and starts a group only in a cycle that puts circulant
// 0 on FIRST_PHASE. The media side reads a beat only when the halves of its
// lanes hold its groups, and a beat that ends a group frees its half.
module kr_ilv_rev
  import kr_pkg::*;
  import kr_code_pkg::*;
  import kr_ilv_pkg::*;
#(
    parameter int unsigned LLR_W       = 6,
    parameter bit          FIRST_PHASE = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic cycle_phase,
    input  logic restart,
    output logic fill_done,

    // word reads, data back two cycles after the request
    output logic                                 word_req,
    output logic [        CIRC_W-1:0]            word_circ,
    output logic [       BLOCK_W-1:0]            word_block,
    input  logic [LLR_WORD_LANES-1:0][LLR_W-1:0] word_data,

    // media side, data TRANSPOSE_LATENCY cycles after the beat is taken
    input  logic                                      media_valid,
    output logic                                      media_ready,
    input  logic        [     GROUP_W-1:0]            media_group,
    input  logic signed [     LOCAL_W-1:0]            media_local,
    input  logic        [GLOBAL_LANES-1:0]            media_mask,
    input  logic                                      media_straddle,
    input  logic                                      media_group_end,
    output logic        [GLOBAL_LANES-1:0][LLR_W-1:0] media_llr
);

  localparam logic [CIRC_W-1:0] LAST_CIRC = CIRC_W'(CODE_CIRCS - 1);
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(GROUPS - 1);
  localparam int unsigned WRITE_STAGES = 2;

  logic [HALVES-1:0][GROUP_W-1:0] half_group_q;
  logic [HALVES-1:0] half_full_q;

  // Fill control
  logic fill_active_q;
  logic fill_done_q;
  logic [GROUP_W-1:0] fill_group_q;
  logic [CIRC_W-1:0] fill_circ_q;
  logic fill_half;
  logic fill_issue;
  logic fill_last;

  assign fill_half  = fill_group_q[0];
  assign fill_issue = fill_active_q && !restart;
  assign fill_last  = fill_issue && (fill_circ_q == LAST_CIRC);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_active_q <= 1'b0;
      fill_done_q   <= 1'b1;
      fill_group_q  <= '0;
      fill_circ_q   <= '0;
    end else if (restart) begin
      fill_active_q <= 1'b0;
      fill_done_q   <= 1'b0;
      fill_group_q  <= '0;
      fill_circ_q   <= '0;
    end else if (!fill_active_q) begin
      if (!fill_done_q && !half_full_q[fill_half] && (half_group_q[fill_half] == fill_group_q) &&
          (cycle_phase != FIRST_PHASE)) begin
        fill_active_q <= 1'b1;
        fill_circ_q   <= '0;
      end
    end else if (fill_issue) begin
      if (fill_last) begin
        fill_active_q <= 1'b0;
        fill_group_q  <= fill_group_q + 1'b1;
        fill_done_q   <= (fill_group_q == LAST_GROUP);
      end else begin
        fill_circ_q <= fill_circ_q + 1'b1;
      end
    end
  end

  assign word_req   = fill_issue && (fill_circ_q != CIRC_W'(SHORT_CIRC));
  assign word_circ  = fill_circ_q;
  assign word_block = fill_group_q + ILV_SKEW[fill_circ_q];
  assign fill_done  = fill_done_q;

  // Word writes two cycles after the request
  logic [WRITE_STAGES-1:0] write_pending_q;
  logic [WRITE_STAGES-1:0][CIRC_W-1:0] write_column_q;
  logic [WRITE_STAGES-1:0][GROUP_W-1:0] write_group_q;
  logic [WRITE_STAGES-1:0] write_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pending_q <= '0;
    end else begin
      write_pending_q <= {write_pending_q[WRITE_STAGES-2:0], word_req};
    end
  end

  always_ff @(posedge clk) begin
    write_column_q <= {write_column_q[WRITE_STAGES-2:0], circ_column(fill_circ_q)};
    write_group_q  <= {write_group_q[WRITE_STAGES-2:0], fill_group_q};
    write_last_q   <= {write_last_q[WRITE_STAGES-2:0], fill_last};
  end

  logic [LLR_WORD_LANES-1:0][LLR_W-1:0] word_rdata_unused;

  // Media side
  logic half_now;
  logic half_next;

  assign half_now = media_group[0];
  assign half_next = !media_group[0];
  assign media_ready = rst_n && !restart && (half_group_q[half_now] == media_group) &&
      half_full_q[half_now] &&
      (!media_straddle || ((half_group_q[half_next] == GROUP_W'(media_group + 1'b1)) &&
      half_full_q[half_next]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_group_q <= {GROUP_W'(1), GROUP_W'(0)};
      half_full_q  <= '0;
    end else if (restart) begin
      half_group_q <= {GROUP_W'(1), GROUP_W'(0)};
      half_full_q  <= '0;
    end else begin
      if (write_pending_q[1] && write_last_q[1]) begin
        half_full_q[write_group_q[1][0]] <= 1'b1;
      end
      if (media_valid && media_ready && media_group_end) begin
        half_full_q[half_now]  <= 1'b0;
        half_group_q[half_now] <= half_group_q[half_now] + GROUP_W'(2);
      end
    end
  end

  kr_ilv_transpose #(
      .LLR_W      (LLR_W),
      .MEDIA_LANES(GLOBAL_LANES)
  ) u_transpose (
      .clk        (clk),
      .rst_n      (rst_n),
      .media_en   (media_valid && media_ready),
      .media_we   (1'b0),
      .media_half (half_now),
      .media_open (half_full_q),
      .media_local(media_local),
      .media_mask (media_mask),
      .media_wdata('0),
      .media_rdata(media_llr),
      .word_en    (write_pending_q[1]),
      .word_we    (1'b1),
      .word_half  (write_group_q[1][0]),
      .word_column(write_column_q[1]),
      .word_wdata (word_data),
      .word_rdata (word_rdata_unused)
  );

endmodule
