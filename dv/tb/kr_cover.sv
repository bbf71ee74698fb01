// Cover points of the test plan seen at the block's ports and at the sequencer
module kr_cover
  import kr_pkg::*;
(
    input logic                  clk_ch,
    input logic                  rst_ch_n,
    input logic                  clk_host,
    input logic                  rst_host_n,
    input logic                  read_gate,
    input logic                  write_gate,
    input logic                  apb_psel,
    input logic                  cmd_axis_tvalid,
    input logic                  cmd_axis_tready,
    input logic                  cmd_axis_tlast,
    input logic [    AXIS_W-1:0] cpl_axis_tdata,
    input logic                  cpl_axis_tvalid,
    input logic                  cpl_axis_tready,
    input logic                  cpl_axis_tlast,
    // channel traffic
    input logic                  wrf_seq_busy,
    input logic                  rx_seq_busy,
    input logic                  rx_seq_replay_busy,
    input logic                  ldpc_busy,
    // gate decisions
    input logic [  ERR_BITS-1:0] error_set,
    input logic                  read_rise,
    input logic                  write_rise,
    // zone frequency
    input logic                  zone_freq_write,
    input logic [    ZONE_W-1:0] zone_freq_zone,
    input logic                  writeback_armed,
    input logic [    ZONE_W-1:0] writeback_zone,
    input logic                  tr_seq_freq_valid,
    input logic                  seq_rx_start,
    input logic                  seq_rx_replay,
    input logic [    ZONE_W-1:0] seq_rx_zone
);

  // Packets in flight on the two streams
  logic cmd_inside_q;
  logic cpl_inside_q;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      cmd_inside_q <= 1'b0;
      cpl_inside_q <= 1'b0;
    end else begin
      if (cmd_axis_tvalid && cmd_axis_tready) begin
        cmd_inside_q <= !cmd_axis_tlast;
      end
      if (cpl_axis_tvalid && cpl_axis_tready) begin
        cpl_inside_q <= !cpl_axis_tlast;
      end
    end
  end

  // Status beat of a completion
  logic status_beat;
  logic [3:0] opcode;
  logic [3:0] status;
  logic [1:0] mark;

  assign status_beat = cpl_axis_tvalid && cpl_axis_tready && !cpl_inside_q;
  assign opcode = cpl_axis_tdata[19:16];
  assign status = cpl_axis_tdata[23:20];
  assign mark = cpl_axis_tdata[31:30];

  // Completion status codes
  c_status_ok :
  cover property (@(posedge clk_host) status_beat && status == ST_OK);
  c_status_decode_fail :
  cover property (@(posedge clk_host) status_beat && status == ST_DECODE_FAIL);
  c_status_crc_fail :
  cover property (@(posedge clk_host) status_beat && status == ST_CRC_FAIL);
  c_status_tag_mismatch :
  cover property (@(posedge clk_host) status_beat && status == ST_TAG_MISMATCH);
  c_status_sync_lost :
  cover property (@(posedge clk_host) status_beat && status == ST_SYNC_LOST);
  c_status_deadline :
  cover property (@(posedge clk_host) status_beat && status == ST_DEADLINE);
  c_status_write_underrun :
  cover property (@(posedge clk_host) status_beat && status == ST_WRITE_UNDERRUN);
  c_status_write_short :
  cover property (@(posedge clk_host) status_beat && status == ST_WRITE_SHORT);
  c_status_bad_command :
  cover property (@(posedge clk_host) status_beat && status == ST_BAD_COMMAND);
  c_status_flushed :
  cover property (@(posedge clk_host) status_beat && status == ST_FLUSHED);

  // Framing, and the reads that deliver data
  c_frame_sm1 :
  cover property (@(posedge clk_host) status_beat && mark == MARK_SM1);
  c_frame_sm2 :
  cover property (@(posedge clk_host) status_beat && mark == MARK_SM2);
  c_read_ok_sm2 :
  cover property (@(posedge clk_host) status_beat && opcode == OP_READ && status == ST_OK &&
                  mark == MARK_SM2);
  c_redecode_ok :
  cover property (@(posedge clk_host) status_beat && opcode == OP_REDECODE && status == ST_OK);

  // Error table: refused packets by cause
  c_refused_opcode :
  cover property (@(posedge clk_host) status_beat && status == ST_BAD_COMMAND && opcode == 4'd0);
  c_refused_fields :
  cover property (@(posedge clk_host) status_beat && status == ST_BAD_COMMAND && opcode != 4'd0);

  // Error table: ignored gates and write errors
  c_error_gate_empty :
  cover property (@(posedge clk_ch) disable iff (!rst_ch_n) error_set[ERR_GATE_EMPTY]);
  c_error_gate_type :
  cover property (@(posedge clk_ch) disable iff (!rst_ch_n) error_set[ERR_GATE_TYPE]);
  c_error_conflict_replay :
  cover property (@(posedge clk_ch) disable iff (!rst_ch_n)
                  error_set[ERR_GATE_CONFLICT] && !write_rise && rx_seq_replay_busy);
  c_error_conflict_gates :
  cover property (@(posedge clk_ch) disable iff (!rst_ch_n)
                  error_set[ERR_GATE_CONFLICT] && read_rise && write_rise);
  c_error_overflow :
  cover property (@(posedge clk_ch) disable iff (!rst_ch_n) error_set[ERR_OVERFLOW]);
  c_error_bad_command :
  cover property (@(posedge clk_ch) disable iff (!rst_ch_n) error_set[ERR_BAD_COMMAND]);
  c_error_write_underrun :
  cover property (@(posedge clk_ch) disable iff (!rst_ch_n) error_set[ERR_WRITE_UNDERRUN]);
  c_error_write_short :
  cover property (@(posedge clk_ch) disable iff (!rst_ch_n) error_set[ERR_WRITE_SHORT]);
  c_error_halted :
  cover property (@(posedge clk_ch) disable iff (!rst_ch_n) error_set[ERR_HALTED]);

  // Software writes of a zone frequency against the read's write-back
  c_freq_writeback :
  cover property (@(posedge clk_ch) disable iff (!rst_ch_n) tr_seq_freq_valid && writeback_armed);
  c_freq_write_in_read :
  cover property (@(posedge clk_ch) disable iff (!rst_ch_n)
                  zone_freq_write && writeback_armed && zone_freq_zone == writeback_zone);
  c_freq_write_at_start :
  cover property (@(posedge clk_ch) disable iff (!rst_ch_n)
                  zone_freq_write && seq_rx_start && !seq_rx_replay && zone_freq_zone == seq_rx_zone);
  c_freq_write_meets_writeback :
  cover property (@(posedge clk_ch) disable iff (!rst_ch_n)
                  zone_freq_write && tr_seq_freq_valid && writeback_armed &&
                  zone_freq_zone == writeback_zone);
  c_freq_write_other_zone :
  cover property (@(posedge clk_ch) disable iff (!rst_ch_n)
                  zone_freq_write && writeback_armed && zone_freq_zone != writeback_zone);

  // Reset of each domain during each kind of traffic. The traffic is read one
  // edge back, because the reset clears it asynchronously.
  c_reset_ch_write :
  cover property (@(posedge clk_ch) $fell(rst_ch_n) && $past(wrf_seq_busy));
  c_reset_ch_read :
  cover property (@(posedge clk_ch) $fell(rst_ch_n) && $past(rx_seq_busy && !rx_seq_replay_busy));
  c_reset_ch_replay :
  cover property (@(posedge clk_ch) $fell(rst_ch_n) && $past(rx_seq_replay_busy));
  c_reset_ch_decode :
  cover property (@(posedge clk_ch) $fell(rst_ch_n) && $past(ldpc_busy));
  c_reset_ch_gates :
  cover property (@(posedge clk_ch) $fell(rst_ch_n) && $past(read_gate || write_gate));
  c_reset_ch_command :
  cover property (@(posedge clk_host) $fell(rst_ch_n) && cmd_inside_q);
  c_reset_ch_completion :
  cover property (@(posedge clk_host) $fell(rst_ch_n) && cpl_inside_q);
  c_reset_ch_apb :
  cover property (@(posedge clk_host) $fell(rst_ch_n) && $past(apb_psel));
  c_reset_host_write :
  cover property (@(posedge clk_host) $fell(rst_host_n) && $past(wrf_seq_busy));
  c_reset_host_read :
  cover property (@(posedge clk_host) $fell(rst_host_n) && $past(rx_seq_busy && !rx_seq_replay_busy));
  c_reset_host_replay :
  cover property (@(posedge clk_host) $fell(rst_host_n) && $past(rx_seq_replay_busy));
  c_reset_host_decode :
  cover property (@(posedge clk_host) $fell(rst_host_n) && $past(ldpc_busy));
  c_reset_host_command :
  cover property (@(posedge clk_host) $fell(rst_host_n) && $past(cmd_inside_q));
  c_reset_host_completion :
  cover property (@(posedge clk_host) $fell(rst_host_n) && $past(cpl_inside_q));
  c_reset_host_apb :
  cover property (@(posedge clk_host) $fell(rst_host_n) && $past(apb_psel));

endmodule
