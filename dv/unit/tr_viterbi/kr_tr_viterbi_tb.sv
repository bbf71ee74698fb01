// Windowed Viterbi against the decisions of the signal model
module kr_tr_viterbi_tb;
  import kr_pkg::*;

  localparam time PERIOD = 2083ps;
  localparam int unsigned WATCHDOG_CYCLES = 5000;

  logic                                 clk;
  logic                                 rst_n;
  logic                                 target_load;
  logic [TARGET_TAPS-1:0][TARGET_W-1:0] target;
  logic                                 in_valid;
  logic                                 in_first;
  logic [      LANES-1:0][    EQ_W-1:0] in_sample;
  logic                                 out_valid;
  logic [      LANES-1:0]               out_decision;
  logic [TARGET_TAPS-2:0]               out_history;

  kr_tr_viterbi u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .target_load (target_load),
      .target      (target),
      .in_valid    (in_valid),
      .in_first    (in_first),
      .in_sample   (in_sample),
      .out_valid   (out_valid),
      .out_decision(out_decision),
      .out_history (out_history)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD / 2) clk = ~clk;
  end

  // Expected words: leaving cycle, decisions, history
  int unsigned expected_cycle[$];
  logic [LANES-1:0] expected_decision[$];
  logic [TARGET_TAPS-2:0] expected_history[$];

  string case_dir;
  int stimulus_file;
  int errors;
  int unsigned compared;

  task automatic skip_header(input int file);
    string line;
    void'($fgets(line, file));
  endtask

  task automatic read_expected(input string path);
    int file;
    int unsigned cycle;
    int unsigned decision;
    int unsigned history;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    skip_header(file);
    while ($fscanf(
        file, "%h %h %h", cycle, decision, history
    ) == 3) begin
      expected_cycle.push_back(cycle);
      expected_decision.push_back(LANES'(decision));
      expected_history.push_back((TARGET_TAPS - 1)'(history));
    end
    $fclose(file);
  endtask

  task automatic check_outputs(input int unsigned cycle);
    if (!out_valid) begin
      if (expected_cycle.size() != 0 && expected_cycle[0] == cycle) begin
        $error("cycle %0d: no word out, expected decisions %02h", cycle, expected_decision[0]);
        errors++;
        void'(expected_cycle.pop_front());
        void'(expected_decision.pop_front());
        void'(expected_history.pop_front());
      end
      return;
    end
    if (expected_cycle.size() == 0 || expected_cycle[0] != cycle) begin
      $error("cycle %0d: a word out where none is expected", cycle);
      errors++;
      return;
    end
    if (out_decision !== expected_decision[0] || out_history !== expected_history[0]) begin
      $error("cycle %0d: decisions %02h history %01h, expected %02h %01h", cycle, out_decision,
             out_history, expected_decision[0], expected_history[0]);
      errors++;
    end
    compared++;
    void'(expected_cycle.pop_front());
    void'(expected_decision.pop_front());
    void'(expected_history.pop_front());
  endtask

  // Reset, valid, load, first, the target and the samples
  localparam int unsigned COLUMNS = 4 + TARGET_TAPS + LANES;

  initial begin
    int unsigned cycle;
    int fields;
    int unsigned value[COLUMNS];
    errors   = 0;
    compared = 0;
    if (!$value$plusargs("case_dir=%s", case_dir)) case_dir = "dv/tests/cases/tr_viterbi";
    read_expected({case_dir, "/expected.hex"});
    stimulus_file = $fopen({case_dir, "/stimulus.hex"}, "r");
    if (stimulus_file == 0) $fatal(1, "cannot open the stimulus in %s", case_dir);
    skip_header(stimulus_file);

    rst_n = 1'b0;
    target_load = 1'b0;
    target = '0;
    in_valid = 1'b0;
    in_first = 1'b0;
    in_sample = '0;
    repeat (3) @(negedge clk);

    cycle = 0;
    while (1) begin
      fields = 0;
      for (int unsigned i = 0; i < COLUMNS; i++) begin
        fields += $fscanf(stimulus_file, "%h", value[i]);
      end
      if (fields != COLUMNS) break;
      rst_n = value[0][0];
      in_valid = value[1][0];
      target_load = value[2][0];
      in_first = value[3][0];
      for (int unsigned m = 0; m < TARGET_TAPS; m++) target[m] = TARGET_W'(value[4+m]);
      for (int unsigned i = 0; i < LANES; i++) in_sample[i] = EQ_W'(value[4+TARGET_TAPS+i]);
      #1;
      check_outputs(cycle);
      @(negedge clk);
      cycle++;
      if (cycle > WATCHDOG_CYCLES)
        $fatal(1, "watchdog: stimulus longer than %0d cycles", WATCHDOG_CYCLES);
    end
    $fclose(stimulus_file);

    if (expected_cycle.size() != 0) begin
      $error("%0d expected words never came out, first at cycle %0d", expected_cycle.size(),
             expected_cycle[0]);
      errors++;
    end
    if (compared == 0) begin
      $error("no word compared");
      errors++;
    end
    $display("%0d words compared over %0d cycles", compared, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
