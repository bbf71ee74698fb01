// Register port of the adaptation unit, one request in flight at a time
module kr_adapt_regs
  import kr_pkg::*;
#(
    localparam int unsigned BINS     = 16,
    localparam int unsigned COUNT_W  = 32,
    localparam int unsigned LENGTH_W = $clog2(FULL_RATE_CYCLES + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic     seq_adapt_reg_valid,
    output logic     adapt_seq_reg_ready,
    input  reg_req_t seq_adapt_reg_req,
    output logic     adapt_seq_rsp_valid,
    output reg_rsp_t adapt_seq_rsp,

    output logic capture_arm,
    output logic capture_clear,
    output logic hist_clear,

    input logic                capture_held,
    input logic                capturing,
    input logic                armed,
    input logic                replaying,
    input logic                replay_empty,
    input logic [LENGTH_W-1:0] capture_length,

    input logic [BINS-1:0][COUNT_W-1:0] hist_count
);

  localparam logic [APB_ADDR_W-1:0] REG_ADAPT_CTRL = ADAPT_BASE + 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_ADAPT_STATUS = ADAPT_BASE + 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_HIST0 = ADAPT_BASE + 12'h100;

  // Control bits
  localparam int unsigned CTRL_CAPTURE_ARM = 0;
  localparam int unsigned CTRL_CAPTURE_CLEAR = 1;
  localparam int unsigned CTRL_HIST_CLEAR = 4;

  // Status fields
  localparam int unsigned STATUS_HELD = 0;
  localparam int unsigned STATUS_CAPTURING = 1;
  localparam int unsigned STATUS_ARMED = 2;
  localparam int unsigned STATUS_REPLAYING = 3;
  localparam int unsigned STATUS_REPLAY_EMPTY = 4;
  localparam int unsigned STATUS_LENGTH = 16;

  localparam int unsigned BIN_W = $clog2(BINS);

  logic                 pending_q;
  reg_req_t             req_q;

  logic                 hit_ctrl;
  logic                 hit_status;
  logic                 hit_hist;
  logic                 misaligned;
  logic                 control_write;
  logic     [BIN_W-1:0] hist_index;
  logic     [     31:0] status_word;
  logic     [     31:0] read_data;
  logic                 read_error;

  // Request capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= seq_adapt_reg_valid && !pending_q;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_adapt_reg_valid && !pending_q) begin
      req_q <= seq_adapt_reg_req;
    end
  end

  assign adapt_seq_reg_ready = !pending_q;

  // Decode
  assign misaligned = req_q.addr[1:0] != 2'b00;
  assign hit_ctrl = req_q.addr == REG_ADAPT_CTRL;
  assign hit_status = req_q.addr == REG_ADAPT_STATUS;
  assign hit_hist = req_q.addr[APB_ADDR_W-1:BIN_W+2] == REG_ERR_HIST0[APB_ADDR_W-1:BIN_W+2] &&
      !misaligned;
  assign hist_index = req_q.addr[BIN_W+1:2];
  assign read_error = !(hit_ctrl || hit_status || hit_hist);

  // Control pulses, applied with the response
  assign control_write = pending_q && req_q.write && hit_ctrl && req_q.strb[0];
  assign capture_arm = control_write && req_q.wdata[CTRL_CAPTURE_ARM];
  assign capture_clear = control_write && req_q.wdata[CTRL_CAPTURE_CLEAR];
  assign hist_clear = control_write && req_q.wdata[CTRL_HIST_CLEAR];

  // Read data
  always_comb begin
    status_word = '0;
    status_word[STATUS_HELD] = capture_held;
    status_word[STATUS_CAPTURING] = capturing;
    status_word[STATUS_ARMED] = armed;
    status_word[STATUS_REPLAYING] = replaying;
    status_word[STATUS_REPLAY_EMPTY] = replay_empty;
    status_word[STATUS_LENGTH+:LENGTH_W] = capture_length;
  end

  always_comb begin
    read_data = '0;
    if (hit_status) begin
      read_data = status_word;
    end else if (hit_hist) begin
      read_data = hist_count[hist_index];
    end
  end

  // Response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adapt_seq_rsp_valid <= 1'b0;
      adapt_seq_rsp <= '0;
    end else begin
      adapt_seq_rsp_valid <= pending_q;
      if (pending_q) begin
        adapt_seq_rsp.rdata  <= req_q.write ? '0 : read_data;
        adapt_seq_rsp.slverr <= read_error;
      end
    end
  end

endmodule
