// Extrinsic and hard-decision output: computes each beat and queues it for its stream
module kr_ldpc_out
  import kr_pkg::*;
#(
    parameter  int unsigned LLR_W   = 6,
    parameter  int unsigned DEC_CPC = 2,
    parameter  int unsigned DEPTH   = 6,
    localparam int unsigned POST_W  = LLR_W + 2
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          out_en_s3,
    input  logic [DEC_CPC-1:0]                            out_zero_s3,
    input  logic [        7:0]                            out_beat_s3,
    input  logic                                          out_hd_mode,
    input  logic                                          out_flush,
    input  logic [DEC_CPC-1:0][CIRC_BITS-1:0][POST_W-1:0] post_s3,
    input  logic [DEC_CPC-1:0][CIRC_BITS-1:0][ LLR_W-1:0] channel_s3,
    output logic                                          out_pop,
    // extrinsic stream
    output logic                                          ldpc_ilv_export_valid,
    output logic [        7:0]                            ldpc_ilv_export_circ,
    output logic [DEC_CPC-1:0][CIRC_BITS-1:0][ LLR_W-1:0] ldpc_ilv_export_llr,
    input  logic                                          ilv_ldpc_export_ready,
    // hard-decision stream
    output logic                                          ldpc_sched_hd_valid,
    output logic [        7:0]                            ldpc_sched_hd_circ,
    output logic [DEC_CPC-1:0][CIRC_BITS-1:0]             ldpc_sched_hd,
    input  logic                                          sched_ldpc_hd_ready
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam logic signed [POST_W:0] LLR_MAX = (POST_W + 1)'((1 << (LLR_W - 1)) - 1);

  typedef struct packed {
    logic [7:0]                                   beat;
    logic [DEC_CPC-1:0][CIRC_BITS-1:0][LLR_W-1:0] value;
  } beat_t;

  beat_t [DEPTH-1:0] entries_q;
  beat_t             computed;
  beat_t             head;
  logic  [PTR_W-1:0] write_ptr_q;
  logic  [PTR_W-1:0] read_ptr_q;
  logic  [  PTR_W:0] count_q;
  logic              head_valid;
  logic              push;

  // Extrinsic E = P - L, or the hard decision in bit 0 of each lane
  always_comb begin
    computed.beat = out_beat_s3;
    for (int slot = 0; slot < int'(DEC_CPC); slot++) begin
      for (int lane = 0; lane < int'(CIRC_BITS); lane++) begin
        logic signed [POST_W:0] difference;
        difference = $signed({post_s3[slot][lane][POST_W-1], post_s3[slot][lane]}) -
            $signed((POST_W + 1)'($signed(channel_s3[slot][lane])));
        if (out_zero_s3[slot]) begin
          computed.value[slot][lane] = '0;
        end else if (out_hd_mode) begin
          computed.value[slot][lane] = LLR_W'(post_s3[slot][lane][POST_W-1]);
        end else if (difference > LLR_MAX) begin
          computed.value[slot][lane] = LLR_W'(LLR_MAX);
        end else if (difference < -LLR_MAX) begin
          computed.value[slot][lane] = LLR_W'(-LLR_MAX);
        end else begin
          computed.value[slot][lane] = LLR_W'(difference);
        end
      end
    end
  end

  // Beat queue, sized by the issue credits. It is a packed register array
  // because a queue this wide is no RAM macro.
  assign push       = out_en_s3 && !out_flush;
  assign head_valid = count_q != '0 && !out_flush;
  assign out_pop    = head_valid && (out_hd_mode ? sched_ldpc_hd_ready : ilv_ldpc_export_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (out_flush) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (out_pop) begin
        read_ptr_q <= (read_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      count_q <= count_q + (PTR_W + 1)'(push) - (PTR_W + 1)'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entries_q[write_ptr_q] <= computed;
    end
  end

  // Head entry. We compare the pointer with each entry instead of indexing,
  // so that the pointer values past the last entry, which never occur, read
  // as zero in the RTL as they do in the netlist rather than as x.
  always_comb begin
    head = '0;
    for (int entry = 0; entry < int'(DEPTH); entry++) begin
      if (read_ptr_q == PTR_W'(entry)) begin
        head = entries_q[entry];
      end
    end
  end

  // Streams
  assign ldpc_ilv_export_valid = head_valid && !out_hd_mode;
  assign ldpc_ilv_export_circ  = 8'(int'(head.beat) * int'(DEC_CPC));
  assign ldpc_ilv_export_llr   = head.value;
  assign ldpc_sched_hd_valid   = head_valid && out_hd_mode;
  assign ldpc_sched_hd_circ    = ldpc_ilv_export_circ;

  always_comb begin
    for (int slot = 0; slot < int'(DEC_CPC); slot++) begin
      for (int lane = 0; lane < int'(CIRC_BITS); lane++) begin
        ldpc_sched_hd[slot][lane] = head.value[slot][lane][0];
      end
    end
  end

endmodule
