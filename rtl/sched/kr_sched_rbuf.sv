// Six result buffers of a converged sector's hard decisions. A buffer is bound
// at the first hard-decision beat of a round, each decoder writing through its
// own path, checked when the round is done, held after an OK completion until
// the sequencer has taken its data, and freed at once when its completion
// carries a failed check.
module kr_sched_rbuf
  import kr_pkg::*;
#(
    parameter int unsigned DEC_CPC = 2,
    parameter int unsigned JOB_W   = 3
) (
    input  logic                                                               clk,
    input  logic                                                               rst_n,
    // hard decisions of the decoders' rounds
    input  logic    [                DECODERS-1:0]                             dec_live,
    input  logic    [                DECODERS-1:0][  JOB_W-1:0]                dec_job,
    input  logic    [                DECODERS-1:0][ LFSR_W-1:0]                dec_seed,
    input  logic    [                DECODERS-1:0][  TAG_W-1:0]                dec_tag,
    input  logic    [                DECODERS-1:0]                             ldpc_sched_done,
    input  logic    [                DECODERS-1:0]                             ldpc_sched_converged,
    input  logic    [                DECODERS-1:0]                             ldpc_sched_hd_valid,
    input  logic    [                DECODERS-1:0][        7:0]                ldpc_sched_hd_circ,
    input  logic    [                DECODERS-1:0][DEC_CPC-1:0][CIRC_BITS-1:0] ldpc_sched_hd,
    output logic    [                DECODERS-1:0]                             sched_ldpc_hd_ready,
    output logic    [                DECODERS-1:0][ RBUF_W-1:0]                bind_rbuf,
    output logic    [$clog2(RESULT_BUFFERS+1)-1:0]                             free_count,
    // check results
    output logic                                                               check_done,
    output logic    [                   JOB_W-1:0]                             check_job,
    output status_e                                                            check_status,
    // completion taken
    input  logic                                                               cpl_take,
    input  logic                                                               cpl_has_rbuf,
    input  logic                                                               cpl_ok,
    input  logic    [                  RBUF_W-1:0]                             cpl_rbuf,
    // data to the sequencer
    input  logic                                                               seq_sched_data_req,
    input  logic    [                  RBUF_W-1:0]                             seq_sched_data_rbuf,
    output logic                                                               sched_seq_data_valid,
    input  logic                                                               seq_sched_data_ready,
    output logic    [                  AXIS_W-1:0]                             sched_seq_data,
    output logic                                                               sched_seq_data_last
);

  localparam int unsigned WORDS = (PAYLOAD_CIRCS + 1) / 2;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned WORD_BITS = 2 * CIRC_BITS;
  localparam int unsigned COUNT_W = $clog2(RESULT_BUFFERS + 1);

  typedef enum logic [2:0] {
    BUF_FREE,
    BUF_FILL,
    BUF_FILLED,
    BUF_CHECK,
    BUF_CHECKED,
    BUF_HELD,
    BUF_OUT
  } buf_state_e;

  buf_state_e [RESULT_BUFFERS-1:0] state_q;
  logic [RESULT_BUFFERS-1:0][JOB_W-1:0] job_q;
  logic [RESULT_BUFFERS-1:0][LFSR_W-1:0] seed_q;
  logic [RESULT_BUFFERS-1:0][TAG_W-1:0] tag_q;

  // A buffer number read from a register is taken as buffer 0 past the last
  // buffer, so that no read can leave the arrays below
  function automatic logic [RBUF_W-1:0] in_range(input logic [RBUF_W-1:0] rbuf);
    return (32'(rbuf) < RESULT_BUFFERS) ? rbuf : '0;
  endfunction

  // Free buffers for the two decoders and the next buffer to check.
  // Decoder 0 binds the lowest free buffer and decoder 1 the highest, so two
  // bindings in one cycle never meet on a buffer. Admission keeps a free buffer
  // for every read in flight, and both decoders then hold a read in flight, so
  // at least two buffers are free.
  logic [RBUF_W-1:0] lowest_free;
  logic [RBUF_W-1:0] highest_free;
  logic [RBUF_W-1:0] lowest_filled;
  logic any_filled;

  always_comb begin
    lowest_free  = '0;
    highest_free = '0;
    for (int b = RESULT_BUFFERS - 1; b >= 0; b--) begin
      if (state_q[b] == BUF_FREE) begin
        lowest_free = RBUF_W'(b);
      end
    end
    for (int b = 0; b < RESULT_BUFFERS; b++) begin
      if (state_q[b] == BUF_FREE) begin
        highest_free = RBUF_W'(b);
      end
    end
    lowest_filled = '0;
    any_filled = 1'b0;
    for (int b = RESULT_BUFFERS - 1; b >= 0; b--) begin
      if (state_q[b] == BUF_FILLED) begin
        lowest_filled = RBUF_W'(b);
        any_filled = 1'b1;
      end
    end
  end

  if (DECODERS != 2) begin : g_decoders
    $error("the result buffers bind from both ends for exactly two decoders");
  end

  assign bind_rbuf[0] = lowest_free;
  assign bind_rbuf[1] = highest_free;

  logic [COUNT_W-1:0] free_sum;

  always_comb begin
    free_sum = '0;
    for (int b = 0; b < RESULT_BUFFERS; b++) begin
      free_sum = free_sum + COUNT_W'(state_q[b] == BUF_FREE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count <= COUNT_W'(RESULT_BUFFERS);
    end else begin
      free_count <= free_sum;
    end
  end

  // Hard-decision writers, one for each decoder
  logic [DECODERS-1:0] filling_q;
  logic [DECODERS-1:0][RBUF_W-1:0] fill_rbuf_q;
  logic [DECODERS-1:0] bind_now;
  logic [DECODERS-1:0] write_q;
  logic [DECODERS-1:0][WORD_W-1:0] write_addr_q;
  logic [DECODERS-1:0][WORD_BITS-1:0] write_data_q;
  logic [DECODERS-1:0] round_filled;

  for (genvar d = 0; d < DECODERS; d++) begin : g_writer
    assign sched_ldpc_hd_ready[d] = 1'b1;
    assign bind_now[d] = ldpc_sched_hd_valid[d] && dec_live[d] && !filling_q[d];
    assign round_filled[d] = ldpc_sched_done[d] && ldpc_sched_converged[d] && filling_q[d];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        filling_q[d]   <= 1'b0;
        fill_rbuf_q[d] <= '0;
        write_q[d]     <= 1'b0;
      end else begin
        if (bind_now[d]) begin
          filling_q[d]   <= 1'b1;
          fill_rbuf_q[d] <= bind_rbuf[d];
        end else if (round_filled[d]) begin
          filling_q[d] <= 1'b0;
        end
        write_q[d] <= ldpc_sched_hd_valid[d] && dec_live[d] &&
            ((DEC_CPC == 2) || ldpc_sched_hd_circ[d][0] ||
             (ldpc_sched_hd_circ[d] == 8'(PAYLOAD_CIRCS - 1)));
      end
    end

    always_ff @(posedge clk) begin
      if (ldpc_sched_hd_valid[d]) begin
        write_addr_q[d] <= WORD_W'(ldpc_sched_hd_circ[d] >> 1);
      end
    end

    // One circulant per beat is paired up before the write
    if (DEC_CPC == 2) begin : g_pair
      always_ff @(posedge clk) begin
        if (ldpc_sched_hd_valid[d]) begin
          write_data_q[d] <= ldpc_sched_hd[d];
        end
      end
    end else begin : g_single
      logic [CIRC_BITS-1:0] even_q;

      always_ff @(posedge clk) begin
        if (ldpc_sched_hd_valid[d]) begin
          if (ldpc_sched_hd_circ[d][0]) begin
            write_data_q[d] <= {ldpc_sched_hd[d][0], even_q};
          end else begin
            write_data_q[d] <= {CIRC_BITS'(0), ldpc_sched_hd[d][0]};
            even_q <= ldpc_sched_hd[d][0];
          end
        end
      end
    end
  end

  // Checker
  logic check_start_q;
  logic [RBUF_W-1:0] check_rbuf_q;
  logic check_busy;
  logic check_ram_en;
  logic [WORD_W-1:0] check_ram_addr;
  logic check_end;
  status_e check_result;
  logic check_pick;

  assign check_pick = any_filled && !check_busy && !check_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_start_q <= 1'b0;
      check_rbuf_q  <= '0;
    end else begin
      check_start_q <= check_pick;
      if (check_pick) begin
        check_rbuf_q <= lowest_filled;
      end
    end
  end

  logic [RESULT_BUFFERS-1:0][WORD_BITS-1:0] ram_rdata;
  logic [RBUF_W-1:0] check_index;

  assign check_index = in_range(check_rbuf_q);

  kr_sched_check #(
      .WORDS(WORDS)
  ) u_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (check_start_q),
      .seed     (seed_q[check_index]),
      .tag      (tag_q[check_index]),
      .busy     (check_busy),
      .ram_en   (check_ram_en),
      .ram_addr (check_ram_addr),
      .ram_rdata(ram_rdata[check_index]),
      .done     (check_end),
      .status   (check_result)
  );

  assign check_done = check_end;
  assign check_job = job_q[check_index];
  assign check_status = check_result;

  // Output reader
  logic out_start_q;
  logic [RBUF_W-1:0] out_rbuf_q;
  logic out_ram_en;
  logic [WORD_W-1:0] out_ram_addr;
  // The sequencer asks for one buffer at a time, so the busy flag is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic out_busy;
  // verilator lint_on UNUSEDSIGNAL
  logic out_end;
  logic [RBUF_W-1:0] out_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_start_q <= 1'b0;
      out_rbuf_q  <= '0;
    end else begin
      out_start_q <= seq_sched_data_req && (state_q[in_range(seq_sched_data_rbuf)] == BUF_HELD);
      if (seq_sched_data_req) begin
        out_rbuf_q <= seq_sched_data_rbuf;
      end
    end
  end

  assign out_index = in_range(out_rbuf_q);

  kr_sched_read #(
      .PIECES(USER_BEATS),
      .WORDS (WORDS)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (out_start_q),
      .seed       (seed_q[out_index]),
      .busy       (out_busy),
      .ram_en     (out_ram_en),
      .ram_addr   (out_ram_addr),
      .ram_rdata  (ram_rdata[out_index]),
      .piece_valid(sched_seq_data_valid),
      .piece_ready(seq_sched_data_ready),
      .piece_data (sched_seq_data),
      .piece_last (sched_seq_data_last)
  );

  assign out_end = sched_seq_data_valid && seq_sched_data_ready && sched_seq_data_last;

  // Buffer RAMs, one port each
  for (genvar b = 0; b < RESULT_BUFFERS; b++) begin : g_buffer
    logic ram_en;
    logic ram_we;
    logic [WORD_W-1:0] ram_addr;
    logic [WORD_BITS-1:0] ram_wdata;
    logic [DECODERS-1:0] writer;

    // At most one writer fills a buffer
    always_comb begin
      for (int d = 0; d < DECODERS; d++) begin
        writer[d] = write_q[d] && (fill_rbuf_q[d] == RBUF_W'(b)) && (state_q[b] == BUF_FILL);
      end
    end

    always_comb begin
      ram_en    = 1'b0;
      ram_we    = 1'b0;
      ram_addr  = '0;
      ram_wdata = '0;
      for (int d = 0; d < DECODERS; d++) begin
        if (writer[d]) begin
          ram_addr  = ram_addr | write_addr_q[d];
          ram_wdata = ram_wdata | write_data_q[d];
        end
      end
      if (writer != '0) begin
        ram_en = 1'b1;
        ram_we = 1'b1;
      end else if (check_ram_en && (check_rbuf_q == RBUF_W'(b))) begin
        ram_en   = 1'b1;
        ram_addr = check_ram_addr;
      end else if (out_ram_en && (out_rbuf_q == RBUF_W'(b))) begin
        ram_en   = 1'b1;
        ram_addr = out_ram_addr;
      end
    end

    kr_ram_1rw #(
        .WIDTH(WORD_BITS),
        .DEPTH(WORDS)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(ram_rdata[b])
    );
  end

  // Buffer states
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= {RESULT_BUFFERS{BUF_FREE}};
      job_q   <= '0;
      seed_q  <= '0;
      tag_q   <= '0;
    end else begin
      for (int b = 0; b < RESULT_BUFFERS; b++) begin
        unique case (state_q[b])
          BUF_FREE: begin
            for (int d = 0; d < DECODERS; d++) begin
              if (bind_now[d] && (bind_rbuf[d] == RBUF_W'(b))) begin
                state_q[b] <= BUF_FILL;
                job_q[b]   <= dec_job[d];
                seed_q[b]  <= dec_seed[d];
                tag_q[b]   <= dec_tag[d];
              end
            end
          end
          BUF_FILL: begin
            for (int d = 0; d < DECODERS; d++) begin
              if (round_filled[d] && filling_q[d] && (fill_rbuf_q[d] == RBUF_W'(b))) begin
                state_q[b] <= BUF_FILLED;
              end
            end
          end
          BUF_FILLED: begin
            if (check_pick && (lowest_filled == RBUF_W'(b))) begin
              state_q[b] <= BUF_CHECK;
            end
          end
          BUF_CHECK: begin
            if (check_end && (check_rbuf_q == RBUF_W'(b))) begin
              state_q[b] <= BUF_CHECKED;
            end
          end
          BUF_CHECKED: begin
            if (cpl_take && cpl_has_rbuf && (cpl_rbuf == RBUF_W'(b))) begin
              state_q[b] <= cpl_ok ? BUF_HELD : BUF_FREE;
            end
          end
          BUF_HELD: begin
            if (seq_sched_data_req && (seq_sched_data_rbuf == RBUF_W'(b))) begin
              state_q[b] <= BUF_OUT;
            end
          end
          BUF_OUT: begin
            if (out_end && (out_rbuf_q == RBUF_W'(b))) begin
              state_q[b] <= BUF_FREE;
            end
          end
          default: state_q[b] <= BUF_FREE;
        endcase
      end
    end
  end

endmodule
