// Write formatter: takes a sector's header and 256 data beats, builds the LDPC codeword in
// one of two buffers, and sends it on the write driver port when the sequencer starts it.
// Each buffer has its own even and odd bank, so intake, encoding and readout of different
// buffers never share a RAM port. Codewords leave oldest first. A drop removes the oldest
// unstarted codeword, or the next one to finish encoding when none is ready yet.
module kr_wrf
  import kr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          port_rst_n,
    input  logic                          seq_wrf_hdr_valid,
    output logic                          seq_wrf_hdr_ready,
    input  kr_pkg::wrf_hdr_t              seq_wrf_hdr,
    input  logic                          seq_wrf_data_valid,
    output logic                          seq_wrf_data_ready,
    input  logic             [127:0]      seq_wrf_data,
    input  logic                          seq_wrf_data_last,
    input  logic                          seq_wrf_data_bad,
    output logic                          wrf_seq_cw_ready,
    input  logic                          seq_wrf_start,
    input  logic             [ 15:0][2:0] seq_wrf_precomp,
    input  logic                          seq_wrf_drop,
    output logic                          wrf_seq_done,
    output logic                          wrf_seq_done_short,
    output logic                          wrf_seq_busy,
    input  logic                          write_gate,
    output logic             [  7:0]      write_nrz,
    output logic             [  7:0][2:0] write_precomp
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned WORDS = CODE_CIRCS / 2;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned DROP_W = CMD_TAG_W + 1;

  typedef enum logic [2:0] {
    BUF_FREE,
    BUF_FILL,
    BUF_ENCODE,
    BUF_READY,
    BUF_SEND
  } buf_state_e;

  buf_state_e [BUFFERS-1:0] buf_state_q;
  logic alloc_q;
  logic fill_buf_q;
  logic encode_buf_q;
  logic head_q;
  logic [DROP_W-1:0] drop_pending_q;

  logic fill_claim;
  logic fill_discard;
  logic fill_done;
  logic fill_wr_en;
  logic fill_wr_odd;
  logic [ADDR_W-1:0] fill_wr_addr;
  logic [CIRC_BITS-1:0] fill_wr_data;

  logic encode_start_q;
  // verilator lint_off UNUSEDSIGNAL
  // Only the bound checker reads these
  logic encode_busy;
  logic out_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic encode_done;
  logic encode_even_en;
  logic encode_odd_en;
  logic encode_we;
  logic [ADDR_W-1:0] encode_addr;
  logic [CIRC_BITS-1:0] encode_wdata;
  logic [CIRC_BITS-1:0] encode_even_rdata;
  logic [CIRC_BITS-1:0] encode_odd_rdata;

  logic head_ready;
  logic drop_fire;
  logic start_take;
  logic send_buf;
  logic media_buf;
  logic media_read_buf_q;
  logic media_fill_start;
  logic [2:0] media_fill_group;
  logic media_fill_abort;
  logic media_fill_done;
  logic media_rd_en;
  logic [ADDR_W-1:0] media_rd_addr;
  logic [CIRC_BITS-1:0] media_even_rdata;
  logic [CIRC_BITS-1:0] media_odd_rdata;
  logic emit_load;
  logic emit_shift;
  logic [LANES-1:0] emit_bits;
  logic [LANES-1:0] frame_word;
  logic frame_word_valid;
  logic frame_cut;

  logic [BUFFERS-1:0][1:0] ram_en;
  logic [BUFFERS-1:0][1:0] ram_we;
  logic [BUFFERS-1:0][1:0][ADDR_W-1:0] ram_addr;
  logic [BUFFERS-1:0][1:0][CIRC_BITS-1:0] ram_wdata;
  logic [BUFFERS-1:0][1:0][CIRC_BITS-1:0] ram_rdata;

  // Intake
  kr_wrf_fill #(
      .ADDR_W(ADDR_W)
  ) u_fill (
      .clk         (clk),
      .rst_n       (rst_n),
      .hdr_valid   (seq_wrf_hdr_valid),
      .hdr_ready   (seq_wrf_hdr_ready),
      .hdr         (seq_wrf_hdr),
      .data_valid  (seq_wrf_data_valid),
      .data_ready  (seq_wrf_data_ready),
      .data        (seq_wrf_data),
      .data_last   (seq_wrf_data_last),
      .data_bad    (seq_wrf_data_bad),
      .buffer_free (buf_state_q[alloc_q] == BUF_FREE),
      .fill_claim  (fill_claim),
      .fill_discard(fill_discard),
      .fill_done   (fill_done),
      .wr_en       (fill_wr_en),
      .wr_odd      (fill_wr_odd),
      .wr_addr     (fill_wr_addr),
      .wr_data     (fill_wr_data)
  );

  // Encoder, shared by both buffers because intake of the next sector outlasts an encode
  kr_wrf_encode #(
      .ADDR_W(ADDR_W)
  ) u_encode (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (encode_start_q),
      .busy          (encode_busy),
      .done          (encode_done),
      .ram_even_en   (encode_even_en),
      .ram_odd_en    (encode_odd_en),
      .ram_we        (encode_we),
      .ram_addr      (encode_addr),
      .ram_wdata     (encode_wdata),
      .ram_even_rdata(encode_even_rdata),
      .ram_odd_rdata (encode_odd_rdata)
  );

  assign encode_even_rdata = ram_rdata[encode_buf_q][0];
  assign encode_odd_rdata = ram_rdata[encode_buf_q][1];

  // Buffer states and order
  assign head_ready = (buf_state_q[head_q] == BUF_READY) && (drop_pending_q == '0);
  assign drop_fire = (buf_state_q[head_q] == BUF_READY) && (drop_pending_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_state_q    <= {BUFFERS{BUF_FREE}};
      alloc_q        <= 1'b0;
      fill_buf_q     <= 1'b0;
      encode_buf_q   <= 1'b0;
      encode_start_q <= 1'b0;
      head_q         <= 1'b0;
      drop_pending_q <= '0;
    end else begin
      encode_start_q <= fill_done;
      drop_pending_q <= drop_pending_q + DROP_W'(seq_wrf_drop) - DROP_W'(drop_fire);

      if (fill_claim) begin
        buf_state_q[alloc_q] <= BUF_FILL;
        fill_buf_q           <= alloc_q;
      end
      if (fill_discard) buf_state_q[fill_buf_q] <= BUF_FREE;
      if (fill_done) begin
        buf_state_q[fill_buf_q] <= BUF_ENCODE;
        encode_buf_q            <= fill_buf_q;
        alloc_q                 <= !alloc_q;
      end
      if (encode_done) buf_state_q[encode_buf_q] <= BUF_READY;
      if (drop_fire) begin
        buf_state_q[head_q] <= BUF_FREE;
        head_q              <= !head_q;
      end else if (start_take) begin
        buf_state_q[head_q] <= BUF_SEND;
        head_q              <= !head_q;
      end
      if (wrf_seq_done) buf_state_q[send_buf] <= BUF_FREE;
    end
  end

  // Sector sequencing
  kr_wrf_frame u_frame (
      .clk             (clk),
      .rst_n           (rst_n),
      .head_buf        (head_q),
      .head_ready      (head_ready),
      .cw_ready        (wrf_seq_cw_ready),
      .start           (seq_wrf_start),
      .write_gate      (write_gate),
      .start_take      (start_take),
      .done            (wrf_seq_done),
      .done_short      (wrf_seq_done_short),
      .busy            (wrf_seq_busy),
      .send_buf        (send_buf),
      .media_buf       (media_buf),
      .media_fill_start(media_fill_start),
      .media_fill_group(media_fill_group),
      .media_fill_abort(media_fill_abort),
      .media_fill_done (media_fill_done),
      .emit_load       (emit_load),
      .emit_shift      (emit_shift),
      .emit_bits       (emit_bits),
      .word            (frame_word),
      .word_valid      (frame_word_valid),
      .cut             (frame_cut)
  );

  // Media readout. A group's 195 words take 98 reads at two banks per cycle, well inside
  // the 585 output cycles of the group before it, so the staging array is always full in time.
  kr_wrf_media #(
      .ADDR_W(ADDR_W)
  ) u_media (
      .clk         (clk),
      .rst_n       (rst_n),
      .fill_start  (media_fill_start),
      .fill_group  (media_fill_group),
      .fill_abort  (media_fill_abort),
      .fill_done   (media_fill_done),
      .rd_en       (media_rd_en),
      .rd_addr     (media_rd_addr),
      .rd_even_data(media_even_rdata),
      .rd_odd_data (media_odd_rdata),
      .emit_load   (emit_load),
      .emit_shift  (emit_shift),
      .emit_bits   (emit_bits)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) media_read_buf_q <= 1'b0;
    else media_read_buf_q <= media_buf;
  end

  assign media_even_rdata = ram_rdata[media_read_buf_q][0];
  assign media_odd_rdata  = ram_rdata[media_read_buf_q][1];

  // Precompensation and output flops
  kr_wrf_precomp u_precomp (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_rst_n   (port_rst_n),
      .table_codes  (seq_wrf_precomp),
      .word         (frame_word),
      .word_valid   (frame_word_valid),
      .cut          (frame_cut),
      .write_nrz    (write_nrz),
      .write_precomp(write_precomp),
      .out_valid    (out_valid)
  );

  // Codeword buffers, port owner chosen by the buffer state
  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      always_comb begin
        ram_en[b][bank]    = 1'b0;
        ram_we[b][bank]    = 1'b0;
        ram_addr[b][bank]  = media_rd_addr;
        ram_wdata[b][bank] = fill_wr_data;
        unique case (buf_state_q[b])
          BUF_FILL: begin
            ram_en[b][bank]   = fill_wr_en && (fill_wr_odd == 1'(bank));
            ram_we[b][bank]   = 1'b1;
            ram_addr[b][bank] = fill_wr_addr;
          end
          BUF_ENCODE: begin
            ram_en[b][bank]    = (bank == 0) ? encode_even_en : encode_odd_en;
            ram_we[b][bank]    = encode_we;
            ram_addr[b][bank]  = encode_addr;
            ram_wdata[b][bank] = encode_wdata;
          end
          BUF_READY, BUF_SEND: begin
            ram_en[b][bank] = media_rd_en && (media_buf == 1'(b));
          end
          default: ;
        endcase
      end

      kr_ram_1rw #(
          .WIDTH(CIRC_BITS),
          .DEPTH(WORDS)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en[b][bank]),
          .we   (ram_we[b][bank]),
          .addr (ram_addr[b][bank]),
          .wdata(ram_wdata[b][bank]),
          .rdata(ram_rdata[b][bank])
      );
    end
  end

endmodule
