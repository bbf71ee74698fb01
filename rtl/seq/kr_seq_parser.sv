// Command packet parser and write data path to the formatter.
// The descriptor beat is checked and takes a queue entry; a WRITE then streams
// its header and 256 data beats to the formatter, and a packet of the wrong
// length is ended there with a bad last beat. A host reset abandons the packet
// in progress and closes an open write stream with a bad last beat.
module kr_seq_parser (
    input logic clk,
    input logic rst_n,

    // command stream
    input  logic         hif_seq_cmd_valid,
    output logic         hif_seq_cmd_ready,
    input  logic [127:0] hif_seq_cmd_data,
    input  logic         hif_seq_cmd_last,

    // control
    input logic        host_reset,
    input logic        host_reset_rise,
    input logic [63:0] drive_key,

    // queue allocation
    input  logic                         queue_full,
    input  logic [kr_pkg::CMD_TAG_W-1:0] queue_alloc_tag,
    output logic                         alloc_valid,
    output logic [                  3:0] alloc_opcode,
    output logic [                 15:0] alloc_cmd_id,
    output logic [                 47:0] alloc_lba,
    output logic [   kr_pkg::ZONE_W-1:0] alloc_zone,
    output logic                         alloc_capture,
    output logic                         alloc_bad,
    output logic                         alloc_packet_end,

    // seed write into the queue
    output logic                         seed_valid,
    output logic [kr_pkg::CMD_TAG_W-1:0] seed_tag,
    output logic [   kr_pkg::LFSR_W-1:0] seed_value,

    // events on the packet in progress
    output logic [kr_pkg::CMD_TAG_W-1:0] packet_tag,
    output logic                         packet_end,
    output logic                         write_verdict,
    output logic                         write_good,
    output logic                         write_refused,
    output logic                         refuse_event,

    // write formatter
    output logic                     seq_wrf_hdr_valid,
    input  logic                     seq_wrf_hdr_ready,
    output kr_pkg::wrf_hdr_t         seq_wrf_hdr,
    output logic                     seq_wrf_data_valid,
    input  logic                     seq_wrf_data_ready,
    output logic             [127:0] seq_wrf_data,
    output logic                     seq_wrf_data_last,
    output logic                     seq_wrf_data_bad
);
  import kr_pkg::*;

  typedef enum logic [1:0] {
    PARSE_DESC,
    PARSE_DATA,
    PARSE_DISCARD
  } parse_state_e;

  localparam int unsigned BEAT_W = $clog2(USER_BEATS);

  parse_state_e                 state_q;
  logic         [   BEAT_W-1:0] beat_q;
  logic         [CMD_TAG_W-1:0] tag_q;
  logic                         header_sent_q;
  logic                         terminate_q;

  cmd_desc_t                    desc;
  logic                         opcode_ok;
  logic                         reserved_ok;
  logic                         capture_ok;
  logic                         length_ok;
  logic                         desc_good;
  logic                         desc_write;

  logic                         desc_ready;
  logic                         data_ready;
  logic                         discard_ready;
  logic                         desc_take;
  logic                         data_take;
  logic                         discard_take;
  logic                         beat_final;
  logic                         out_free;
  logic                         terminate_load;

  logic                         seed_out_valid;
  logic         [   LFSR_W-1:0] seed_out;
  logic         [CMD_TAG_W-1:0] seed_out_tag;
  logic                         seed_out_write;
  logic         [    TAG_W-1:0] seed_out_lba_tag;

  // Descriptor checks
  assign desc = cmd_desc_t'(hif_seq_cmd_data);
  assign opcode_ok = (desc.opcode == OP_READ) || (desc.opcode == OP_WRITE) ||
      (desc.opcode == OP_REDECODE);
  assign reserved_ok = (desc.reserved_lo == '0) && (desc.reserved_mid == '0) &&
      (desc.reserved_hi == '0);
  assign capture_ok = !desc.capture || (desc.opcode == OP_READ);
  assign length_ok = (desc.opcode == OP_WRITE) ? !hif_seq_cmd_last : hif_seq_cmd_last;
  assign desc_good = opcode_ok && reserved_ok && capture_ok && length_ok;
  assign desc_write = desc_good && (desc.opcode == OP_WRITE);

  // Stream ready
  assign out_free = !seq_wrf_data_valid || seq_wrf_data_ready;
  assign desc_ready = (state_q == PARSE_DESC) && !host_reset && !queue_full &&
      !seq_wrf_hdr_valid && !terminate_q;
  assign data_ready = (state_q == PARSE_DATA) && header_sent_q && !terminate_q && !host_reset &&
      out_free;
  assign discard_ready = (state_q == PARSE_DISCARD) && !host_reset;
  assign hif_seq_cmd_ready = desc_ready || data_ready || discard_ready;

  assign desc_take = hif_seq_cmd_valid && desc_ready;
  assign data_take = hif_seq_cmd_valid && data_ready;
  assign discard_take = hif_seq_cmd_valid && discard_ready;
  assign beat_final = (beat_q == BEAT_W'(USER_BEATS - 1));
  assign terminate_load = terminate_q && header_sent_q && out_free;

  // Allocation
  assign alloc_valid = desc_take;
  assign alloc_opcode = opcode_ok ? desc.opcode : 4'h0;
  assign alloc_cmd_id = desc.cmd_id;
  assign alloc_lba = desc.lba;
  assign alloc_zone = desc.zone;
  assign alloc_capture = desc.capture;
  assign alloc_bad = !desc_good;
  assign alloc_packet_end = hif_seq_cmd_last;

  // Events on the packet in progress
  always_comb begin
    packet_end = 1'b0;
    write_verdict = 1'b0;
    write_good = 1'b0;
    write_refused = 1'b0;
    if (host_reset_rise) begin
      packet_end = (state_q != PARSE_DESC);
      write_verdict = (state_q == PARSE_DATA);
    end else if (data_take) begin
      packet_end = hif_seq_cmd_last;
      write_verdict = hif_seq_cmd_last || beat_final;
      write_good = hif_seq_cmd_last && beat_final;
      write_refused = !(hif_seq_cmd_last && beat_final) && (hif_seq_cmd_last || beat_final);
    end else if (discard_take) begin
      packet_end = hif_seq_cmd_last;
    end
  end
  assign packet_tag   = tag_q;
  assign refuse_event = (desc_take && !desc_good) || write_refused;

  // Parser state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PARSE_DESC;
      beat_q <= '0;
      tag_q <= '0;
      header_sent_q <= 1'b0;
      terminate_q <= 1'b0;
    end else begin
      if (host_reset_rise) begin
        state_q <= PARSE_DESC;
        if (state_q == PARSE_DATA) begin
          terminate_q <= 1'b1;
        end
      end else if (desc_take) begin
        tag_q  <= queue_alloc_tag;
        beat_q <= '0;
        if (desc_write) begin
          state_q <= PARSE_DATA;
          header_sent_q <= 1'b0;
        end else if (!hif_seq_cmd_last) begin
          state_q <= PARSE_DISCARD;
        end
      end else if (data_take) begin
        beat_q <= beat_q + 1'b1;
        if (hif_seq_cmd_last) begin
          state_q <= PARSE_DESC;
        end else if (beat_final) begin
          state_q <= PARSE_DISCARD;
        end
      end else if (discard_take && hif_seq_cmd_last) begin
        state_q <= PARSE_DESC;
      end

      if (seq_wrf_hdr_valid && seq_wrf_hdr_ready) begin
        header_sent_q <= 1'b1;
      end
      if (terminate_load) begin
        terminate_q <= 1'b0;
      end
    end
  end

  // Seed pipeline
  kr_seq_seed u_seed (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(desc_take),
      .in_lba(desc.lba),
      .in_key(drive_key),
      .in_tag(queue_alloc_tag),
      .in_write(desc_write),
      .out_valid(seed_out_valid),
      .out_seed(seed_out),
      .out_tag(seed_out_tag),
      .out_write(seed_out_write),
      .out_lba_tag(seed_out_lba_tag)
  );

  assign seed_valid = seed_out_valid;
  assign seed_tag   = seed_out_tag;
  assign seed_value = seed_out;

  // Formatter header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_wrf_hdr_valid <= 1'b0;
    end else if (seed_out_valid && seed_out_write) begin
      seq_wrf_hdr_valid <= 1'b1;
    end else if (seq_wrf_hdr_ready) begin
      seq_wrf_hdr_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (seed_out_valid && seed_out_write) begin
      seq_wrf_hdr.lba_tag <= seed_out_lba_tag;
      seq_wrf_hdr.seed <= seed_out;
    end
  end

  // Formatter data beat register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_wrf_data_valid <= 1'b0;
      seq_wrf_data_last  <= 1'b0;
      seq_wrf_data_bad   <= 1'b0;
    end else if (data_take) begin
      seq_wrf_data_valid <= 1'b1;
      seq_wrf_data_last  <= hif_seq_cmd_last || beat_final;
      seq_wrf_data_bad   <= !(hif_seq_cmd_last && beat_final) && (hif_seq_cmd_last || beat_final);
    end else if (terminate_load) begin
      seq_wrf_data_valid <= 1'b1;
      seq_wrf_data_last  <= 1'b1;
      seq_wrf_data_bad   <= 1'b1;
    end else if (seq_wrf_data_ready) begin
      seq_wrf_data_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (data_take) begin
      seq_wrf_data <= hif_seq_cmd_data;
    end else if (terminate_load) begin
      seq_wrf_data <= '0;
    end
  end

endmodule
