// Unit testbench of the two-port RAM wrapper at shapes that the synthesis
// model builds from flops, from one macro bank and from several banks
module tb_kr_ram_1r1w;

  // Testbench counters start from their declarations
  // verilator lint_off BLKSEQ
  // verilator lint_off PROCASSINIT

  localparam int unsigned SHAPES = 12;
  localparam int unsigned WATCHDOG_CYCLES = 8000;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  logic        [SHAPES-1:0] done;
  int unsigned              errors[SHAPES];

  // Flops, small and at the 4,096-bit limit
  tb_kr_ram_1r1w_shape #(
      .WIDTH     (20),
      .DEPTH     (12),
      .EARLY_ADDR(1'b0)
  ) u_flops_small (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_kr_ram_1r1w_shape #(
      .WIDTH     (64),
      .DEPTH     (64),
      .EARLY_ADDR(1'b1)
  ) u_flops_limit (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  // A single word, where the address has one bit and only 0 is used
  tb_kr_ram_1r1w_shape #(
      .WIDTH     (9),
      .DEPTH     (1),
      .EARLY_ADDR(1'b1)
  ) u_one_word (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  // One bank of 64x64 macros in three slices, the last 22 bits wide
  tb_kr_ram_1r1w_shape #(
      .WIDTH     (150),
      .DEPTH     (64),
      .EARLY_ADDR(1'b0)
  ) u_one_bank (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  // One bank of 32x46 macros in four slices, 30 of 32 words used
  tb_kr_ram_1r1w_shape #(
      .WIDTH     (150),
      .DEPTH     (30),
      .EARLY_ADDR(1'b1)
  ) u_one_small_bank (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  // Three banks of 64x64 macros, 22 words in the last, two slices
  tb_kr_ram_1r1w_shape #(
      .WIDTH     (100),
      .DEPTH     (150),
      .EARLY_ADDR(1'b0)
  ) u_banks (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  tb_kr_ram_1r1w_shape #(
      .WIDTH     (100),
      .DEPTH     (150),
      .EARLY_ADDR(1'b1)
  ) u_banks_early (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  // Five banks of 32x46 macros, 2 words in the last
  tb_kr_ram_1r1w_shape #(
      .WIDTH     (90),
      .DEPTH     (130),
      .EARLY_ADDR(1'b1)
  ) u_small_banks_early (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  // Ten banks of 64x64 macros, 24 words in the last, one 8-bit slice
  tb_kr_ram_1r1w_shape #(
      .WIDTH     (8),
      .DEPTH     (600),
      .EARLY_ADDR(1'b1)
  ) u_narrow_early (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8])
  );

  // 4,097 bits, just past the flop limit: four banks, 49 words in the last
  tb_kr_ram_1r1w_shape #(
      .WIDTH     (17),
      .DEPTH     (241),
      .EARLY_ADDR(1'b0)
  ) u_past_limit (
      .clk   (clk),
      .done  (done[9]),
      .errors(errors[9])
  );

  // Two full banks of two full slices
  tb_kr_ram_1r1w_shape #(
      .WIDTH     (128),
      .DEPTH     (128),
      .EARLY_ADDR(1'b1)
  ) u_square_early (
      .clk   (clk),
      .done  (done[10]),
      .errors(errors[10])
  );

  // 24 full banks of two slices, the last 34 bits wide
  tb_kr_ram_1r1w_shape #(
      .WIDTH     (98),
      .DEPTH     (1536),
      .EARLY_ADDR(1'b1)
  ) u_deep_early (
      .clk   (clk),
      .done  (done[11]),
      .errors(errors[11])
  );

  // Verdict once every shape is done, or the watchdog
  int unsigned cycle = 0;
  int unsigned total_errors;

  always @(posedge clk) begin
    cycle++;
    if (&done) begin
      total_errors = 0;
      foreach (errors[index]) total_errors += errors[index];
      $display("%0d shapes in %0d cycles", SHAPES, cycle);
      if (total_errors == 0) $display("PASS tb_kr_ram_1r1w");
      else $error("FAIL tb_kr_ram_1r1w: %0d errors", total_errors);
      $finish;
    end
    if (cycle > WATCHDOG_CYCLES) begin
      $error("watchdog: %0d cycles, shapes done %b", cycle, done);
      $finish;
    end
  end

  // verilator lint_on PROCASSINIT
  // verilator lint_on BLKSEQ

endmodule
