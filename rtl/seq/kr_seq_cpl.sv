// Completion sender for the oldest queue entry.
// A finished entry at the retire pointer gives its status beat, and a read
// with status OK then pulls its 256 data beats from the scheduler's result
// buffer. Entries of an earlier epoch are retired without output, but their
// data is still drained so that the scheduler frees the buffer.
module kr_seq_cpl (
    input logic clk,
    input logic rst_n,

    input logic                       host_reset_rise,
    input logic [kr_pkg::EPOCH_W-1:0] epoch,

    // oldest entry
    input  logic                       retire_ready,
    input  logic [                3:0] retire_opcode,
    input  logic [               15:0] retire_cmd_id,
    input  logic [               47:0] retire_lba,
    input  logic [                3:0] retire_status,
    input  logic [                1:0] retire_global_iters,
    input  logic [                3:0] retire_local_iters,
    input  logic [                1:0] retire_mark,
    input  logic [               15:0] retire_erasures,
    input  logic [ kr_pkg::RBUF_W-1:0] retire_rbuf,
    input  logic                       retire_started,
    input  logic [kr_pkg::EPOCH_W-1:0] retire_epoch,
    output logic                       retire_ack,

    // completion stream
    output logic         seq_hif_cpl_valid,
    input  logic         seq_hif_cpl_ready,
    output logic [127:0] seq_hif_cpl_data,
    output logic         seq_hif_cpl_last,

    // result data
    output logic                      seq_sched_data_req,
    output logic [kr_pkg::RBUF_W-1:0] seq_sched_data_rbuf,
    input  logic                      sched_seq_data_valid,
    output logic                      seq_sched_data_ready,
    input  logic [             127:0] sched_seq_data,
    input  logic                      sched_seq_data_last,

    // events
    output logic flushed_event,
    output logic epoch_drop_event
);
  import kr_pkg::*;

  typedef enum logic {
    CPL_STATUS,
    CPL_DATA
  } cpl_state_e;

  cpl_state_e  state_q;
  logic        discard_q;
  logic        out_free;
  logic        current;
  logic        with_data;
  logic        read_report;
  logic        take_entry;
  logic        data_take;
  cpl_status_t status_beat;

  assign out_free = !seq_hif_cpl_valid || seq_hif_cpl_ready;
  assign current = (retire_epoch == epoch);
  assign read_report = retire_started &&
      ((retire_opcode == OP_READ) || (retire_opcode == OP_REDECODE));
  assign with_data = retire_started && (retire_status == ST_OK) &&
      ((retire_opcode == OP_READ) || (retire_opcode == OP_REDECODE));
  assign take_entry = (state_q == CPL_STATUS) && retire_ready && !seq_hif_cpl_valid &&
      !host_reset_rise;
  assign seq_sched_data_ready = (state_q == CPL_DATA) && (discard_q || out_free);
  assign data_take = sched_seq_data_valid && seq_sched_data_ready;

  // Status beat
  always_comb begin
    status_beat = '0;
    status_beat.cmd_id = retire_cmd_id;
    status_beat.opcode = opcode_e'(retire_opcode);
    status_beat.status = status_e'(retire_status);
    status_beat.lba = retire_lba;
    if (read_report) begin
      status_beat.global_iters = retire_global_iters;
      status_beat.local_iters = retire_local_iters;
      status_beat.mark = mark_e'(retire_mark);
      status_beat.erasures = retire_erasures;
    end
  end

  // The entry is freed when the last beat of its completion is taken, or at
  // once when the completion is discarded. In the status state the output
  // register can only hold the last beat of a packet.
  assign retire_ack = (take_entry && !current && !with_data) ||
      (data_take && sched_seq_data_last && discard_q) ||
      (seq_hif_cpl_valid && seq_hif_cpl_last && (state_q == CPL_STATUS) &&
       (seq_hif_cpl_ready || host_reset_rise));
  assign flushed_event = take_entry && current && (retire_status == ST_FLUSHED);
  assign epoch_drop_event = take_entry && !current && retire_started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CPL_STATUS;
      discard_q <= 1'b0;
      seq_sched_data_req <= 1'b0;
      seq_sched_data_rbuf <= '0;
    end else begin
      seq_sched_data_req <= 1'b0;
      if (take_entry && with_data) begin
        state_q <= CPL_DATA;
        discard_q <= !current;
        seq_sched_data_req <= 1'b1;
        seq_sched_data_rbuf <= retire_rbuf;
      end else if (data_take && sched_seq_data_last) begin
        state_q <= CPL_STATUS;
      end
      if (host_reset_rise) begin
        discard_q <= 1'b1;
      end
    end
  end

  // Output register. A host reset withdraws the beat on offer because the host
  // side has just emptied its FIFO and must not see the rest of the packet.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_hif_cpl_valid <= 1'b0;
      seq_hif_cpl_last  <= 1'b0;
    end else if (host_reset_rise) begin
      seq_hif_cpl_valid <= 1'b0;
    end else if (take_entry && current) begin
      seq_hif_cpl_valid <= 1'b1;
      seq_hif_cpl_last  <= !with_data;
    end else if (data_take && !discard_q) begin
      seq_hif_cpl_valid <= 1'b1;
      seq_hif_cpl_last  <= sched_seq_data_last;
    end else if (seq_hif_cpl_ready) begin
      seq_hif_cpl_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_entry && current) begin
      seq_hif_cpl_data <= status_beat;
    end else if (data_take && !discard_q) begin
      seq_hif_cpl_data <= sched_seq_data;
    end
  end

endmodule
