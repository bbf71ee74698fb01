// Assertions for the front end
module kr_fe_checker #(
    parameter int unsigned FIR_TAPS = 12
) (
    input logic clk,
    input logic rst_n,

    input logic                     read_gate,
    input logic                     seq_rx_start,
    input logic                     seq_rx_replay,
    input logic                     adapt_fe_replay_valid,
    input logic                     adapt_fe_tap_valid,
    input logic                     fe_eq_valid,
    input logic                     fe_eq_first,
    input logic [kr_pkg::LANES-1:0] fe_eq_erasure,
    input logic                     fe_ta_flag,

    input logic                                        loop_update_s3,
    input logic [        23:0]                         base_dc,
    input logic [        23:0]                         agc_gain,
    input logic                                        agc_tracking,
    input logic                                        agc_track_s5,
    input logic [FIR_TAPS-1:0][kr_pkg::FIR_COEF_W-1:0] fir_tap
);

  localparam int unsigned LATENCY = 12;

  // Assertions sample the reset that the design uses asynchronously
  // verilator lint_off SYNCASYNCNET

  // Expected input valid bits, newest first. A replay start drops every word
  // still inside the unit, and from the start the read gate adds no words
  // until it is seen low after the replayed words.
  typedef enum logic [1:0] {
    GATE_OPEN,
    GATE_HELD_BEFORE_WORDS,
    GATE_HELD_IN_WORDS
  } gate_state_t;

  gate_state_t gate_state_q;
  logic replay_start;
  logic gate_word;
  logic [LATENCY:0] input_valid_q;
  logic [LATENCY:0] input_replayed_q;

  assign replay_start = seq_rx_start && seq_rx_replay;
  assign gate_word = read_gate && !replay_start && (gate_state_q == GATE_OPEN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_state_q <= GATE_OPEN;
    end else if (replay_start) begin
      gate_state_q <= GATE_HELD_BEFORE_WORDS;
    end else begin
      case (gate_state_q)
        GATE_HELD_BEFORE_WORDS: if (adapt_fe_replay_valid) gate_state_q <= GATE_HELD_IN_WORDS;
        GATE_HELD_IN_WORDS: if (!adapt_fe_replay_valid && !read_gate) gate_state_q <= GATE_OPEN;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_valid_q    <= '0;
      input_replayed_q <= '0;
    end else if (replay_start) begin
      input_valid_q    <= '0;
      input_replayed_q <= '0;
    end else begin
      input_valid_q    <= {input_valid_q[LATENCY-1:0], adapt_fe_replay_valid || gate_word};
      input_replayed_q <= {input_replayed_q[LATENCY-1:0], adapt_fe_replay_valid};
    end
  end

  a_known_outputs :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fe_eq_valid, fe_eq_first, fe_eq_erasure, fe_ta_flag}
  ))
  else $error("front-end control output unknown");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) fe_eq_valid == input_valid_q[LATENCY])
  else $error("fe_eq_valid is not the valid bit of the word taken %0d cycles earlier", LATENCY);

  a_flag_whole_word :
  assert property (@(posedge clk) disable iff (!rst_n) fe_eq_erasure == {kr_pkg::LANES{fe_ta_flag}})
  else $error("erasure flags differ within a word or from fe_ta_flag");

  a_flag_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fe_ta_flag |-> fe_eq_valid)
  else $error("asperity flag on an invalid word");

  // Record marks. Each start gets exactly one mark, on the word taken in the
  // first cycle of its read gate or on its first replay word, and a read's
  // mark comes within the latency of its start.
  logic [LATENCY:0] gate_rise_q;
  logic [LATENCY:0] replay_rise_q;
  logic gate_q;
  logic replay_q;
  logic record_replay_q;
  logic mark_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q          <= 1'b0;
      replay_q        <= 1'b0;
      gate_rise_q     <= '0;
      replay_rise_q   <= '0;
      record_replay_q <= 1'b0;
      mark_owed_q     <= 1'b0;
    end else begin
      gate_q        <= read_gate;
      replay_q      <= adapt_fe_replay_valid;
      gate_rise_q   <= {gate_rise_q[LATENCY-1:0], read_gate && !gate_q};
      replay_rise_q <= {replay_rise_q[LATENCY-1:0], adapt_fe_replay_valid && !replay_q};
      if (seq_rx_start) begin
        record_replay_q <= seq_rx_replay;
        mark_owed_q     <= 1'b1;
      end else if (fe_eq_first) begin
        mark_owed_q <= 1'b0;
      end
    end
  end

  a_first_valid :
  assert property (@(posedge clk) disable iff (!rst_n) fe_eq_first |-> fe_eq_valid)
  else $error("record mark on an invalid word");

  a_first_owed :
  assert property (@(posedge clk) disable iff (!rst_n) fe_eq_first |-> mark_owed_q && !seq_rx_start)
  else $error("record mark with no start waiting for it");

  a_start_marked :
  assert property (@(posedge clk) disable iff (!rst_n) seq_rx_start |-> !mark_owed_q)
  else $error("start before the previous start's record mark");

  a_first_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_eq_first |-> (record_replay_q ? replay_rise_q[LATENCY] : gate_rise_q[LATENCY]))
  else $error("record mark not on the first word of the gate or the replay");

  a_read_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_rx_start && !seq_rx_replay |-> ##[1:LATENCY] fe_eq_first)
  else $error("read start without its record mark");

  // Replay records. After a replay start the first word out is the replay's
  // first word, and the run of words that it opens holds replayed words only.
  logic replay_quiet_q;
  logic replay_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_quiet_q <= 1'b0;
      replay_run_q   <= 1'b0;
    end else begin
      if (replay_start) begin
        replay_quiet_q <= 1'b1;
      end else if (fe_eq_first) begin
        replay_quiet_q <= 1'b0;
      end
      replay_run_q <= fe_eq_valid && (replay_run_q || (fe_eq_first && record_replay_q));
    end
  end

  a_replay_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) replay_quiet_q && fe_eq_valid |-> fe_eq_first)
  else $error("a word left between a replay start and the replay's first word");

  a_replay_record_words :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_eq_valid && (replay_run_q || (fe_eq_first && record_replay_q)) |-> input_replayed_q[LATENCY])
  else $error("a word of a replay record that was not replayed");

  a_baseline_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_rx_start && !loop_update_s3 |=> $stable(
      base_dc
  ))
  else $error("baseline estimate moved while held");

  a_gain_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_rx_start && !agc_track_s5 |=> $stable(
      agc_gain
  ) || $rose(
      agc_tracking
  ))
  else $error("gain moved outside a tracking update or the preset");

  a_gain_start :
  assert property (@(posedge clk) disable iff (!rst_n) seq_rx_start |=> !agc_tracking)
  else $error("tracking survived a start");

  a_taps_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    !seq_rx_start && !adapt_fe_tap_valid |=> $stable(
      fir_tap
  ))
  else $error("FIR taps changed without a load");

endmodule
