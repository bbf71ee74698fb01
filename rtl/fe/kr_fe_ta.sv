// Thermal-asperity detector on the 16-sample sum of restored samples.
// A word is detected when the magnitude of that sum exceeds four times the
// threshold. The erasure flag covers the guard before and after every detected
// word, which works because the data path holds the words eight cycles behind
// the detector. The loop hold covers the detected word and the guard after.
module kr_fe_ta
  import kr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [6:0] threshold,
    input logic [7:0] guard_before,
    input logic [7:0] guard_after,

    input logic [ADC_W+3:0] base_ta_sum_s2,
    input logic [ADC_W+3:0] base_ta_sum_s3,

    output logic ta_loop_hold_s3,
    output logic ta_out_flag
);

  localparam int unsigned SUM_W = ADC_W + 4;
  localparam int unsigned WINDOW_W = SUM_W + 1;
  localparam int unsigned LEAD_MAX = 8;
  localparam int unsigned LEAD_W = $clog2(LEAD_MAX + 1);
  localparam int unsigned SPAN_W = 9;

  logic detect_q;
  logic [LEAD_MAX:1] history_q;
  logic [7:0] hold_count_q;
  logic [SPAN_W-1:0] flag_count_q;

  logic signed [WINDOW_W-1:0] window_sum;
  logic [WINDOW_W-1:0] window_magnitude;
  logic [LEAD_W-1:0] lead_guard;
  logic [2**LEAD_W-1:0] lead_taps;
  logic lead;

  // Detection
  assign window_sum = WINDOW_W'($signed(base_ta_sum_s2)) + WINDOW_W'($signed(base_ta_sum_s3));
  assign window_magnitude = window_sum[WINDOW_W-1] ? WINDOW_W'(-window_sum) : WINDOW_W'(window_sum);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detect_q <= 1'b0;
    end else begin
      detect_q <= (threshold != '0) && (window_magnitude > WINDOW_W'({threshold, 2'b00}));
    end
  end

  // Loop hold over the guard after
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count_q <= '0;
    end else if (detect_q) begin
      hold_count_q <= guard_after;
    end else if (hold_count_q != '0) begin
      hold_count_q <= hold_count_q - 8'd1;
    end
  end

  // Erasure span, eight words behind the detector
  assign lead_guard = (guard_before > 8'(LEAD_MAX)) ? LEAD_W'(LEAD_MAX) : LEAD_W'(guard_before);
  assign lead_taps = (2 ** LEAD_W)'({history_q, detect_q});
  assign lead = lead_taps[LEAD_W'(LEAD_MAX)-lead_guard];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
      flag_count_q <= '0;
    end else begin
      history_q <= {history_q[LEAD_MAX-1:1], detect_q};
      if (lead) begin
        flag_count_q <= SPAN_W'(guard_after) + SPAN_W'(lead_guard);
      end else if (flag_count_q != '0) begin
        flag_count_q <= flag_count_q - SPAN_W'(1);
      end
    end
  end

  assign ta_loop_hold_s3 = detect_q || (hold_count_q != '0);
  assign ta_out_flag = lead || (flag_count_q != '0);

endmodule
