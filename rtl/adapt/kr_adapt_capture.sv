// Capture buffer with its writer and replay reader. A capturing READ stores the
// ADC words that the front end took, starting two words before its start pulse
// because the sequencer judges the gate two edges after sampling it. A replay
// reads the words back one per cycle into the front end, or plays zeros when
// nothing is held. Both sides share one single-port RAM, never at once.
module kr_adapt_capture
  import kr_pkg::*;
#(
    parameter  int unsigned DEPTH   = FULL_RATE_CYCLES,
    localparam int unsigned WORD_W  = LANES * ADC_W,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [LANES-1:0][ADC_W-1:0] adc_sample,
    input logic                        read_gate,
    input logic                        seq_rx_start,
    input logic                        seq_rx_capture,
    input logic                        seq_rx_replay,

    output logic                        rx_seq_replay_busy,
    output logic                        adapt_fe_replay_valid,
    output logic [LANES-1:0][ADC_W-1:0] adapt_fe_replay_sample,

    input logic capture_arm,
    input logic capture_clear,

    output logic               capture_held,
    output logic               capturing,
    output logic               armed,
    output logic               replay_empty,
    output logic [COUNT_W-1:0] capture_length
);

  localparam int unsigned START_DELAY = 2;
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  logic [START_DELAY-1:0][WORD_W-1:0] word_delay_q;
  logic [START_DELAY-1:0]             gate_delay_q;

  logic                               read_start;
  logic                               replay_start;
  logic                               capture_start;
  logic                               capture_present;
  logic                               capture_run;
  logic                               capture_write;
  logic                               capture_end;
  logic [    COUNT_W-1:0]             count_base;
  logic [    COUNT_W-1:0]             count_next;

  logic                               capturing_q;
  logic                               held_q;
  logic                               armed_q;
  logic [    COUNT_W-1:0]             count_q;

  logic                               issuing_q;
  logic                               issue_zero_q;
  logic [     ADDR_W-1:0]             issue_addr_q;
  logic [     ADDR_W-1:0]             issue_last_q;
  logic                               read_s1_q;
  logic                               read_s2_q;
  logic                               zero_s1_q;
  logic                               zero_s2_q;
  logic                               busy_q;
  logic                               replay_empty_q;

  logic                               ram_en_q;
  logic                               ram_we_q;
  logic [     ADDR_W-1:0]             ram_addr_q;
  logic [     WORD_W-1:0]             ram_wdata_q;
  logic [     WORD_W-1:0]             ram_rdata;

  // Word and gate history
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_delay_q <= '0;
    end else begin
      gate_delay_q <= {gate_delay_q[START_DELAY-2:0], read_gate};
    end
  end

  always_ff @(posedge clk) begin
    word_delay_q <= {word_delay_q[START_DELAY-2:0], WORD_W'(adc_sample)};
  end

  // Start decode
  assign read_start = seq_rx_start && !seq_rx_replay;
  assign replay_start = seq_rx_start && seq_rx_replay;
  assign capture_present = count_q != '0;
  assign capture_start = read_start && (seq_rx_capture || armed_q) && !busy_q && !capture_clear;

  // The oldest delayed word is the start word when starting, and the next
  // word of a running capture after that
  assign capture_run = capture_start || (capturing_q && !replay_start && !capture_clear);
  assign capture_write = capture_run && gate_delay_q[START_DELAY-1];
  assign count_base = capture_start ? '0 : count_q;
  assign count_next = count_base + COUNT_W'(capture_write);
  assign capture_end = !capture_write || (count_next == FULL_COUNT);

  // Capture state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capturing_q <= 1'b0;
      held_q <= 1'b0;
      count_q <= '0;
    end else if (capture_clear) begin
      capturing_q <= 1'b0;
      held_q <= 1'b0;
      count_q <= '0;
    end else if (capture_run) begin
      capturing_q <= !capture_end;
      held_q <= capture_end && (count_next != '0);
      count_q <= count_next;
    end else if (capturing_q && replay_start) begin
      capturing_q <= 1'b0;
      held_q <= 1'b1;
    end
  end

  // One-shot arm, taken by the next READ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else if (capture_arm) begin
      armed_q <= 1'b1;
    end else if (capture_clear || (read_start && !busy_q)) begin
      armed_q <= 1'b0;
    end
  end

  // Replay address generator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q <= 1'b0;
      issue_zero_q <= 1'b0;
      issue_addr_q <= '0;
      issue_last_q <= '0;
      replay_empty_q <= 1'b0;
    end else if (replay_start) begin
      issuing_q <= 1'b1;
      issue_zero_q <= !capture_present;
      issue_addr_q <= '0;
      issue_last_q <= capture_present ? ADDR_W'(count_q - 1'b1) : LAST_ADDR;
      replay_empty_q <= !capture_present;
    end else if (issuing_q) begin
      issuing_q <= issue_addr_q != issue_last_q;
      issue_addr_q <= issue_addr_q + 1'b1;
    end
  end

  // Replay read pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1_q <= 1'b0;
      read_s2_q <= 1'b0;
      zero_s1_q <= 1'b0;
      zero_s2_q <= 1'b0;
      busy_q <= 1'b0;
      adapt_fe_replay_valid <= 1'b0;
      adapt_fe_replay_sample <= '0;
    end else begin
      read_s1_q <= issuing_q;
      read_s2_q <= read_s1_q;
      zero_s1_q <= issue_zero_q;
      zero_s2_q <= zero_s1_q;
      busy_q <= replay_start || issuing_q || read_s1_q || read_s2_q;
      adapt_fe_replay_valid <= read_s2_q;
      if (read_s2_q) begin
        adapt_fe_replay_sample <= zero_s2_q ? '0 : ram_rdata;
      end else begin
        adapt_fe_replay_sample <= '0;
      end
    end
  end

  // RAM port, written by the capture and read by the replay
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_en_q   <= 1'b0;
      ram_we_q   <= 1'b0;
      ram_addr_q <= '0;
    end else begin
      ram_en_q <= capture_write || (issuing_q && !issue_zero_q);
      ram_we_q <= capture_write;
      if (capture_write) begin
        ram_addr_q <= ADDR_W'(count_base);
      end else if (issuing_q) begin
        ram_addr_q <= issue_addr_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture_write) begin
      ram_wdata_q <= word_delay_q[START_DELAY-1];
    end
  end

  kr_ram_1rw #(
      .WIDTH(WORD_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en_q),
      .we   (ram_we_q),
      .addr (ram_addr_q),
      .wdata(ram_wdata_q),
      .rdata(ram_rdata)
  );

  assign rx_seq_replay_busy = busy_q;
  assign capture_held = held_q;
  assign capturing = capturing_q;
  assign armed = armed_q;
  assign replay_empty = replay_empty_q;
  assign capture_length = count_q;

endmodule
