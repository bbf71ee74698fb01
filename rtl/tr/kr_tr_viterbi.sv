// Windowed 16-state Viterbi that gives the timing loop its decisions
//
// Every equalized word gets its own window of 24 samples (the word before it,
// its own and the word after), run from equal metrics through a pipeline of 12
// stages of two steps, so one window starts and one ends every cycle. A stage
// works on its samples two cycles before its add-compare-select. Register
// exchange carries the bits of the word and its 4-bit history along with the
// metrics, and an all-pairs search picks the lowest-numbered best end state.
// A cycle without a valid word reads as a word of zero samples. Every stage
// has its own table of ideal samples, which moves on with the window, so a
// window runs on the target of the record of the word it decides.
module kr_tr_viterbi
  import kr_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 target_load,
    input  logic [TARGET_TAPS-1:0][TARGET_W-1:0] target,
    input  logic                                 in_valid,
    input  logic                                 in_first,
    input  logic [      LANES-1:0][    EQ_W-1:0] in_sample,
    output logic                                 out_valid,
    output logic [      LANES-1:0]               out_decision,
    output logic [TARGET_TAPS-2:0]               out_history
);

  // Stage s takes its samples from the word (2 s) / 8 places into the window,
  // s cycles after the window's first word arrives, so stage 0 works on the
  // input port and stage s on the word that arrived s - 1 - (2 s) / 8 cycles
  // before the line's first entry.
  localparam int unsigned WORD_STAGES = LANES / VITERBI_STEPS_PER_STAGE;
  localparam int unsigned LINE_DEPTH = VITERBI_STAGES - 1 - (VITERBI_STAGES - 1) / WORD_STAGES;

  logic [VITERBI_HYPOTHESES-1:0][VITERBI_IDEAL_W-1:0] next_ideal_q;
  logic pending_q;
  logic [VITERBI_HYPOTHESES-1:0][VITERBI_IDEAL_W-1:0] empty_ideal;
  logic [VITERBI_HYPOTHESES-1:0][VITERBI_IDEAL_W-1:0] window_ideal;
  logic [VITERBI_STAGES-1:1][VITERBI_HYPOTHESES-1:0][VITERBI_IDEAL_W-1:0] window_ideal_q;
  logic [VITERBI_STAGES-1:1] window_move;
  logic [VITERBI_STAGES-1:2] window_move_q;
  logic [LANES-1:0][EQ_W-1:0] word;
  logic [LINE_DEPTH-1:0][LANES-1:0][EQ_W-1:0] line_q;
  logic [VITERBI_STAGES-1:0][VITERBI_STEPS_PER_STAGE-1:0][EQ_W-1:0] stage_sample;
  logic [VITERBI_STAGES:0][VITERBI_STATES-1:0][VITERBI_METRIC_W-1:0] metric;
  logic [VITERBI_STAGES:0][VITERBI_STATES-1:0][VITERBI_KEPT-1:0] survivor;
  logic [VITERBI_STATES-1:0] best;
  logic [VITERBI_KEPT-1:0] kept;
  logic [VITERBI_LATENCY-1:0] valid_q;

  // Ideal samples of the record that the last load began
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_ideal_q <= '0;
    end else if (target_load) begin
      for (int unsigned h = 0; h < VITERBI_HYPOTHESES; h++) begin
        next_ideal_q[h] <= target_ideal(target, TARGET_TAPS'(h));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (target_load) begin
      pending_q <= 1'b1;
    end else if (in_valid && in_first) begin
      pending_q <= 1'b0;
    end
  end

  // Ideal samples of each window. A window entering stage 0 keeps the table
  // of the window before it, unless it starts on an empty cycle between the
  // load and the record's first word. The cycle before a first word is always
  // empty, so the window of the first word takes the new table there, and
  // every later window of the record inherits it.
  assign empty_ideal = pending_q ? next_ideal_q : window_ideal_q[1];
  assign window_ideal = in_valid ? window_ideal_q[1] : empty_ideal;

  // The tables only move while a new record is on its way through the stages
  assign window_move[1] = pending_q;

  for (genvar s = 2; s < VITERBI_STAGES; s++) begin : g_window_move
    assign window_move[s] = window_move_q[s];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_move_q <= '0;
    end else begin
      window_move_q <= window_move[VITERBI_STAGES-2:1];
    end
  end

  for (genvar s = 1; s < VITERBI_STAGES; s++) begin : g_window_ideal
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_ideal_q[s] <= '0;
      end else if (window_move[s]) begin
        window_ideal_q[s] <= s == 1 ? window_ideal : window_ideal_q[s-1];
      end
    end
  end

  // Sample line
  assign word = in_valid ? in_sample : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_q <= '0;
    end else begin
      line_q <= {line_q[LINE_DEPTH-2:0], word};
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < VITERBI_STAGES; s++) begin
      for (int unsigned k = 0; k < VITERBI_STEPS_PER_STAGE; k++) begin
        int unsigned lane;
        lane = (VITERBI_STEPS_PER_STAGE * s + k) % LANES;
        if (s == 0) stage_sample[s][k] = in_sample[lane];
        else stage_sample[s][k] = line_q[s-1-s/WORD_STAGES][lane];
      end
    end
  end

  // Trellis
  assign metric[0]   = '0;
  assign survivor[0] = '0;

  // Stage 0 subtracts the table of the window before it from valid samples
  for (genvar s = 0; s < VITERBI_STAGES; s++) begin : g_stage
    localparam int unsigned TABLE = s == 0 ? 1 : s;

    kr_tr_viterbi_stage #(
        .STAGE(s)
    ) u_stage (
        .clk        (clk),
        .rst_n      (rst_n),
        .ideal      (window_ideal_q[TABLE]),
        .sample     (stage_sample[s]),
        .empty      (s == 0 && !in_valid),
        .empty_ideal(empty_ideal),
        .metric     (metric[s]),
        .survivor   (survivor[s]),
        .metric_q   (metric[s+1]),
        .survivor_q (survivor[s+1])
    );
  end

  // Best end state, the lowest-numbered of smallest metric
  always_comb begin
    for (int unsigned t = 0; t < VITERBI_STATES; t++) begin
      best[t] = 1'b1;
      for (int unsigned u = 0; u < VITERBI_STATES; u++) begin
        if (u < t && metric[VITERBI_STAGES][u] <= metric[VITERBI_STAGES][t]) best[t] = 1'b0;
        if (u > t && metric[VITERBI_STAGES][u] < metric[VITERBI_STAGES][t]) best[t] = 1'b0;
      end
    end
  end

  always_comb begin
    kept = '0;
    for (int unsigned t = 0; t < VITERBI_STATES; t++) begin
      if (best[t]) kept = kept | survivor[VITERBI_STAGES][t];
    end
  end

  // Outputs
  always_ff @(posedge clk) begin
    out_decision <= kept[VITERBI_KEPT-1-:LANES];
    for (int unsigned m = 0; m < VITERBI_HISTORY; m++) begin
      out_history[m] <= kept[VITERBI_HISTORY-1-m];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[VITERBI_LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_q[VITERBI_LATENCY-1];

endmodule
