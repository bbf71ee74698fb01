// Write formatter assertions, bound into kr_wrf
module kr_wrf_checker
  import kr_pkg::*;
  import kr_code_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        port_rst_n,
    input logic                        seq_wrf_hdr_valid,
    input logic                        seq_wrf_hdr_ready,
    input wrf_hdr_t                    seq_wrf_hdr,
    input logic                        seq_wrf_data_valid,
    input logic                        seq_wrf_data_ready,
    input logic     [ AXIS_W-1:0]      seq_wrf_data,
    input logic                        seq_wrf_data_last,
    input logic                        seq_wrf_data_bad,
    input logic                        wrf_seq_cw_ready,
    input logic                        seq_wrf_start,
    input logic                        seq_wrf_drop,
    input logic                        wrf_seq_done,
    input logic                        wrf_seq_done_short,
    input logic                        wrf_seq_busy,
    // internals
    input logic     [        1:0][2:0] buf_state,
    input logic     [        1:0][1:0] ram_en,
    input logic     [        1:0][1:0] ram_we,
    input logic                        fill_wr_en,
    input logic                        fill_buf,
    input logic                        encode_start,
    input logic                        encode_busy,
    input logic                        encode_we,
    input logic                        encode_buf,
    input logic     [CMD_TAG_W:0]      drop_pending,
    input logic                        start_take,
    input logic                        out_valid,
    input logic     [        7:0]      write_nrz,
    input logic     [        7:0][2:0] write_precomp
);

  // Buffer state encoding of kr_wrf
  localparam logic [2:0] BUF_FILL = 3'd1;
  localparam logic [2:0] BUF_ENCODE = 3'd2;

  int unsigned sector_cycles;

  // The encoder relies on the parity part of the base matrix: column 172 with one non-zero
  // shift in rows 0 and 23 and shift 0 in row 11, and the zero-shift dual diagonal.
  initial begin
    int faults;
    faults = 0;
    for (int r = 0; r < int'(CODE_ROWS); r++) begin
      if ((r == 0 || r == int'(CODE_ROWS) - 1) ?
          (BASE_SHIFT[r][INFO_CIRCS] != BASE_SHIFT[0][INFO_CIRCS] || BASE_SHIFT[0][INFO_CIRCS] <= 0) :
          (BASE_SHIFT[r][INFO_CIRCS] != ((r == 11) ? 0 : -1)))
        faults++;
      for (int k = 0; k < int'(PARITY_CIRCS) - 1; k++) begin
        if (BASE_SHIFT[r][INFO_CIRCS+1+k] != ((r == k || r == k + 1) ? 0 : -1)) faults++;
      end
    end
    for (int c = 0; c < int'(INFO_CIRCS); c++) begin
      int weight;
      weight = 0;
      for (int r = 0; r < int'(CODE_ROWS); r++) if (BASE_SHIFT[r][c] >= 0) weight++;
      if (weight != 4) faults++;
    end
    if (faults != 0) $error("base matrix has %0d entries the encoder cannot handle", faults);
  end

  default clocking cb @(posedge clk);
  endclocking

  // The reset is sampled here on purpose, the design uses it only as an asynchronous reset
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // Inputs hold while offered
  hdr_stable :
  assert property (seq_wrf_hdr_valid && !seq_wrf_hdr_ready |=> seq_wrf_hdr_valid && $stable(
      seq_wrf_hdr
  ))
  else $error("header changed while not accepted");

  data_stable :
  assert property (seq_wrf_data_valid && !seq_wrf_data_ready |=> seq_wrf_data_valid && $stable(
      {seq_wrf_data, seq_wrf_data_last, seq_wrf_data_bad}
  ))
  else $error("data beat changed while not accepted");

  // Buffer ownership
  for (genvar b = 0; b < 2; b++) begin : g_buffer
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      write_owned :
      assert property (ram_en[b][bank] && ram_we[b][bank] |->
                       buf_state[b] == BUF_FILL || buf_state[b] == BUF_ENCODE)
      else $error("write to buffer %0d bank %0d in state %0d", b, bank, buf_state[b]);
    end
  end

  fill_owned :
  assert property (fill_wr_en |-> buf_state[fill_buf] == BUF_FILL)
  else $error("intake writes a buffer it does not own");

  encode_owned :
  assert property (encode_we |-> buf_state[encode_buf] == BUF_ENCODE)
  else $error("encoder writes a buffer it does not own");

  encode_free :
  assert property (encode_start |-> !encode_busy)
  else $error("encoder started while busy");

  drop_no_overflow :
  assert property (!(&drop_pending))
  else $error("pending drop count saturated");

  // Sequencer protocol
  start_ready :
  assert property (seq_wrf_start |-> wrf_seq_cw_ready && !wrf_seq_busy)
  else $error("start without a ready codeword or while busy");

  start_drop_apart :
  assert property (!(seq_wrf_start && seq_wrf_drop))
  else $error("start and drop in one cycle");

  done_pulse :
  assert property (wrf_seq_done |=> !wrf_seq_done)
  else $error("done longer than one cycle");

  short_with_done :
  assert property (wrf_seq_done_short |-> wrf_seq_done)
  else $error("short without done");

  // Port reset. The port flops sample the flops above them, so the core reset
  // must come only inside a port reset, or its clear would cross to them.
  core_reset_in_port_reset :
  assert property (disable iff (1'b0) !rst_n |-> !port_rst_n)
  else $error("core reset outside a port reset");

  port_release_with_core :
  assert property (disable iff (1'b0) $rose(port_rst_n) |-> $rose(rst_n))
  else $error("port reset released without the core reset");

  // The outputs clear at once. We check them from the second edge of the
  // reset, because at power-up the reset can be low with no falling edge.
  port_reset_clear :
  assert property (disable iff (1'b0)
                   !port_rst_n ##1 !port_rst_n |-> write_nrz == '0 && write_precomp == '0)
  else $error("write port not clear in its reset");

  // Output timing. A sector cut by a port reset never resumes on the port,
  // because the port is released only with the core reset.
  first_group :
  assert property (disable iff (!rst_n || !port_rst_n)
                   start_take |-> !out_valid ##1 !out_valid [* 4] ##1 out_valid)
  else $error("first group not five edges after start");

  output_in_sector :
  assert property (out_valid |-> wrf_seq_busy)
  else $error("output outside a sector");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sector_cycles <= 0;
    else if (start_take) sector_cycles <= 0;
    else if (out_valid) sector_cycles <= sector_cycles + 1;
  end

  full_sector_length :
  assert property (disable iff (!rst_n || !port_rst_n)
                   wrf_seq_done && !wrf_seq_done_short |-> sector_cycles == SECTOR_CYCLES)
  else $error("full sector sent %0d cycles", sector_cycles);

endmodule
