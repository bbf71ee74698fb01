// Register port of the adaptation unit, one request in flight at a time
module kr_adapt_regs
  import kr_pkg::*;
#(
    localparam int unsigned BINS         = 16,
    localparam int unsigned LLR_BINS     = 1 << (LLR_W_MAX - 1),
    localparam int unsigned COUNT_W      = 32,
    localparam int unsigned LENGTH_W     = $clog2(FULL_RATE_CYCLES + 1),
    localparam int unsigned MU_W         = 4,
    localparam int unsigned DECIMATION_W = 3,
    localparam int unsigned WINDOWS_W    = 16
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
    output logic llr_hist_clear,

    input logic                capture_held,
    input logic                capturing,
    input logic                armed,
    input logic                replaying,
    input logic                replay_empty,
    input logic [LENGTH_W-1:0] capture_length,

    input logic [    BINS-1:0][COUNT_W-1:0] hist_count,
    input logic [LLR_BINS-1:0][COUNT_W-1:0] llr_hist_count,

    output logic                    tap_enable,
    output logic                    tap_freeze,
    output logic                    target_enable,
    output logic                    target_freeze,
    output logic                    sign_error,
    output logic                    carry,
    output logic [DECIMATION_W-1:0] decimation,
    output logic [        MU_W-1:0] tap_mu,
    output logic [        MU_W-1:0] target_mu,
    output logic                    llr_accumulate,

    input logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] tap,
    input logic [ TARGET_TAPS-1:0][  TARGET_W-1:0] target,
    input logic [   WINDOWS_W-1:0]                 windows,
    input logic                                    sector_open,
    input logic                                    target_applied,

    output logic [FIR_TAPS_MAX-1:0]               tap_write,
    output logic [  FIR_COEF_W-1:0]               tap_write_value,
    output logic [ TARGET_TAPS-1:0]               target_write,
    output logic [ TARGET_TAPS-1:0][TARGET_W-1:0] target_write_value
);

  localparam logic [APB_ADDR_W-1:0] REG_ADAPT_CTRL = ADAPT_BASE + 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_ADAPT_STATUS = ADAPT_BASE + 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_LMS_CTRL = ADAPT_BASE + 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_LMS_STATUS = ADAPT_BASE + 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_LLR_HIST_CFG = ADAPT_BASE + 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_HIST0 = ADAPT_BASE + 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_LMS_TAP0 = ADAPT_BASE + 12'h200;
  localparam logic [APB_ADDR_W-1:0] REG_LMS_TARGET = ADAPT_BASE + 12'h240;
  localparam logic [APB_ADDR_W-1:0] REG_LMS_TARGET4 = ADAPT_BASE + 12'h244;
  localparam logic [APB_ADDR_W-1:0] REG_LLR_HIST0 = ADAPT_BASE + 12'h300;

  // Control bits
  localparam int unsigned CTRL_CAPTURE_ARM = 0;
  localparam int unsigned CTRL_CAPTURE_CLEAR = 1;
  localparam int unsigned CTRL_HIST_CLEAR = 4;
  localparam int unsigned CTRL_LLR_HIST_CLEAR = 5;

  // Status fields
  localparam int unsigned STATUS_HELD = 0;
  localparam int unsigned STATUS_CAPTURING = 1;
  localparam int unsigned STATUS_ARMED = 2;
  localparam int unsigned STATUS_REPLAYING = 3;
  localparam int unsigned STATUS_REPLAY_EMPTY = 4;
  localparam int unsigned STATUS_LENGTH = 16;

  // LMS control and status fields
  localparam int unsigned LMS_TAP_EN = 0;
  localparam int unsigned LMS_TAP_FREEZE = 1;
  localparam int unsigned LMS_TARGET_EN = 2;
  localparam int unsigned LMS_TARGET_FREEZE = 3;
  localparam int unsigned LMS_SIGN_ERROR = 4;
  localparam int unsigned LMS_CARRY = 5;
  localparam int unsigned LMS_DECIMATION = 8;
  localparam int unsigned LMS_TAP_MU = 16;
  localparam int unsigned LMS_TARGET_MU = 24;
  localparam int unsigned LMS_STATUS_APPLIED = 0;
  localparam int unsigned LMS_STATUS_OPEN = 1;
  localparam int unsigned LMS_STATUS_WINDOWS = 16;
  localparam logic [APB_DATA_W-1:0] LMS_CTRL_MASK = 32'h0F0F_073F;

  localparam int unsigned BIN_W = $clog2(BINS);
  localparam int unsigned LLR_BIN_W = $clog2(LLR_BINS);
  localparam int unsigned TAP_INDEX_W = $clog2(FIR_TAPS_MAX);

  logic     pending_q;
  reg_req_t req_q;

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
  logic                   misaligned;
  logic                   hit_ctrl;
  logic                   hit_status;
  logic                   hit_lms_ctrl;
  logic                   hit_lms_status;
  logic                   hit_llr_cfg;
  logic                   hit_hist;
  logic                   hit_tap;
  logic                   hit_target;
  logic                   hit_target4;
  logic                   hit_llr_hist;
  logic [      BIN_W-1:0] hist_index;
  logic [  LLR_BIN_W-1:0] llr_index;
  logic [TAP_INDEX_W-1:0] tap_index;
  logic                   read_error;

  assign misaligned = req_q.addr[1:0] != 2'b00;
  assign hit_ctrl = req_q.addr == REG_ADAPT_CTRL;
  assign hit_status = req_q.addr == REG_ADAPT_STATUS;
  assign hit_lms_ctrl = req_q.addr == REG_LMS_CTRL;
  assign hit_lms_status = req_q.addr == REG_LMS_STATUS;
  assign hit_llr_cfg = req_q.addr == REG_LLR_HIST_CFG;
  assign hit_hist = req_q.addr[APB_ADDR_W-1:BIN_W+2] == REG_ERR_HIST0[APB_ADDR_W-1:BIN_W+2] &&
      !misaligned;
  assign hit_tap = req_q.addr[APB_ADDR_W-1:TAP_INDEX_W+2] ==
      REG_LMS_TAP0[APB_ADDR_W-1:TAP_INDEX_W+2] && !misaligned;
  assign hit_target = req_q.addr == REG_LMS_TARGET;
  assign hit_target4 = req_q.addr == REG_LMS_TARGET4;
  assign hit_llr_hist = req_q.addr[APB_ADDR_W-1:LLR_BIN_W+2] ==
      REG_LLR_HIST0[APB_ADDR_W-1:LLR_BIN_W+2] && !misaligned;
  assign hist_index = req_q.addr[BIN_W+1:2];
  assign llr_index = req_q.addr[LLR_BIN_W+1:2];
  assign tap_index = req_q.addr[TAP_INDEX_W+1:2];
  assign read_error = !(hit_ctrl || hit_status || hit_lms_ctrl || hit_lms_status || hit_llr_cfg ||
      hit_hist || hit_tap || hit_target || hit_target4 || hit_llr_hist);

  // Writes, applied with the response
  logic                  write_take;
  logic [APB_DATA_W-1:0] byte_mask;
  logic                  control_write;

  assign write_take = pending_q && req_q.write;
  always_comb begin
    for (int i = 0; i < APB_STRB_W; i++) begin
      byte_mask[8*i+:8] = {8{req_q.strb[i]}};
    end
  end

  assign control_write = write_take && hit_ctrl && req_q.strb[0];
  assign capture_arm = control_write && req_q.wdata[CTRL_CAPTURE_ARM];
  assign capture_clear = control_write && req_q.wdata[CTRL_CAPTURE_CLEAR];
  assign hist_clear = control_write && req_q.wdata[CTRL_HIST_CLEAR];
  assign llr_hist_clear = control_write && req_q.wdata[CTRL_LLR_HIST_CLEAR];

  // Configuration registers
  logic [APB_DATA_W-1:0] lms_ctrl_q;
  logic                  llr_cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lms_ctrl_q <= '0;
      llr_cfg_q  <= 1'b0;
    end else if (write_take) begin
      if (hit_lms_ctrl) begin
        lms_ctrl_q <= ((lms_ctrl_q & ~byte_mask) | (req_q.wdata & byte_mask)) & LMS_CTRL_MASK;
      end
      if (hit_llr_cfg && req_q.strb[0]) begin
        llr_cfg_q <= req_q.wdata[0];
      end
    end
  end

  assign tap_enable = lms_ctrl_q[LMS_TAP_EN];
  assign tap_freeze = lms_ctrl_q[LMS_TAP_FREEZE];
  assign target_enable = lms_ctrl_q[LMS_TARGET_EN];
  assign target_freeze = lms_ctrl_q[LMS_TARGET_FREEZE];
  assign sign_error = lms_ctrl_q[LMS_SIGN_ERROR];
  assign carry = lms_ctrl_q[LMS_CARRY];
  assign decimation = lms_ctrl_q[LMS_DECIMATION+:DECIMATION_W];
  assign tap_mu = lms_ctrl_q[LMS_TAP_MU+:MU_W];
  assign target_mu = lms_ctrl_q[LMS_TARGET_MU+:MU_W];
  assign llr_accumulate = llr_cfg_q;

  // Tap and target writes, merged with the current values byte by byte
  logic [APB_DATA_W-1:0] tap_word;

  assign tap_word = APB_DATA_W'(tap[tap_index]);
  assign tap_write_value = (tap[tap_index] & ~byte_mask[FIR_COEF_W-1:0]) |
      (req_q.wdata[FIR_COEF_W-1:0] & byte_mask[FIR_COEF_W-1:0]);

  always_comb begin
    tap_write = '0;
    if (write_take && hit_tap && req_q.strb[1:0] != '0) begin
      tap_write[tap_index] = 1'b1;
    end
  end

  always_comb begin
    target_write = '0;
    target_write_value = target;
    for (int j = 0; j < TARGET_TAPS - 1; j++) begin
      if (write_take && hit_target && req_q.strb[j]) begin
        target_write[j] = 1'b1;
        target_write_value[j] = req_q.wdata[8*j+:8];
      end
    end
    if (write_take && hit_target4 && req_q.strb[0]) begin
      target_write[TARGET_TAPS-1] = 1'b1;
      target_write_value[TARGET_TAPS-1] = req_q.wdata[7:0];
    end
  end

  // Read data
  logic [APB_DATA_W-1:0] status_word;
  logic [APB_DATA_W-1:0] lms_status_word;
  logic [APB_DATA_W-1:0] read_data;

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
    lms_status_word = '0;
    lms_status_word[LMS_STATUS_APPLIED] = target_applied;
    lms_status_word[LMS_STATUS_OPEN] = sector_open;
    lms_status_word[LMS_STATUS_WINDOWS+:WINDOWS_W] = windows;
  end

  always_comb begin
    read_data = '0;
    if (hit_status) begin
      read_data = status_word;
    end else if (hit_lms_ctrl) begin
      read_data = lms_ctrl_q;
    end else if (hit_lms_status) begin
      read_data = lms_status_word;
    end else if (hit_llr_cfg) begin
      read_data = APB_DATA_W'(llr_cfg_q);
    end else if (hit_hist) begin
      read_data = hist_count[hist_index];
    end else if (hit_tap) begin
      read_data = tap_word;
    end else if (hit_target) begin
      read_data = {target[3], target[2], target[1], target[0]};
    end else if (hit_target4) begin
      read_data = APB_DATA_W'(target[4]);
    end else if (hit_llr_hist) begin
      read_data = llr_hist_count[llr_index];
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
