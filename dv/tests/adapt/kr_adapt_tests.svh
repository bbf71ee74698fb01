// Adaptation, capture and replay tests, included inside kr_tb

// An adaptation test runs the operation list of adapt_case.py with the read
// interpreter, plus the operations below, whose codes start at 0x40.
localparam logic [7:0] AOP_APB_LOG = 8'h40;
localparam logic [7:0] AOP_APB_SUM = 8'h42;
localparam logic [7:0] AOP_APB_COPY = 8'h43;
localparam logic [7:0] AOP_PHASE_LOG = 8'h44;

int adapt_log_fd;

function automatic bit adapt_test_exists(input string name);
  case (name)
    "adapt_target_redecode", "adapt_target_redecode_low_snr", "adapt_target_lms", "adapt_capture_held",
        "adapt_redecode_empty", "adapt_reset_replay", "adapt_lms", "adapt_lms_short":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

function automatic void adapt_log_open();
  if (adapt_log_fd == 0) begin
    adapt_log_fd = $fopen({case_dir, "/adapt_log.txt"}, "w");
    if (adapt_log_fd == 0) $fatal(1, "cannot open %s/adapt_log.txt", case_dir);
  end
endfunction

// Register read written to adapt_log.txt as "reg ADDR VALUE", or a failure if
// the access is refused
task automatic adapt_apb_log(input int index, input logic [11:0] addr);
  logic [31:0] data;
  logic slverr;
  apb_read(addr, data, slverr);
  adapt_log_open();
  if (slverr !== 1'b0) begin
    read_fail(index, $sformatf("APB read 0x%03h for the log answered pslverr=%b", addr, slverr));
    $fwrite(adapt_log_fd, "reg %03h error\n", addr);
  end else begin
    $fwrite(adapt_log_fd, "reg %03h %08h\n", addr, data);
  end
  $fflush(adapt_log_fd);
endtask

// Sum of b registers from address a, against c
task automatic adapt_apb_sum(input int index, input logic [11:0] first, input int count,
                             input longint unsigned expected);
  logic [31:0] data;
  logic slverr;
  longint unsigned sum = 0;
  for (int n = 0; n < count; n++) begin
    apb_read(first + 12'(4 * n), data, slverr);
    if (slverr !== 1'b0)
      read_fail(index, $sformatf("APB read 0x%03h answered pslverr", first + 12'(4 * n)));
    sum += data;
  end
  if (sum != expected)
    read_fail(index, $sformatf(
              "registers 0x%03h to 0x%03h sum to %0d, expected %0d",
              first,
              first + 12'(4 * (count - 1)),
              sum,
              expected
              ));
endtask

// Register a read and written unchanged to register b, as software copies
// the adapted values into a profile
task automatic adapt_apb_copy(input int index, input logic [11:0] from, input logic [11:0] to);
  logic [31:0] data;
  logic slverr;
  apb_read(from, data, slverr);
  if (slverr !== 1'b0) read_fail(index, $sformatf("APB read 0x%03h answered pslverr", from));
  apb_write(to, data, 4'hF, slverr);
  if (slverr !== 1'b0) read_fail(index, $sformatf("APB write 0x%03h answered pslverr", to));
  $display("kr_tb: 0x%08h copied from 0x%03h to 0x%03h", data, from, to);
endtask

task automatic run_adapt_test(input string name);
  write_op_t op;
  bit done;
  if (!capture_on)
    $fatal(1, "adaptation test %s needs +case_dir=DIR with the generated files", name);
  $readmemh({case_dir, "/ops.hex"}, write_ops);
  $readmemh({case_dir, "/beats.hex"}, write_beats);
  $readmemh({case_dir, "/cpls.hex"}, write_cpls);
  $readmemh({case_dir, "/read_data.hex"}, read_data);
  write_events_fd = $fopen({case_dir, "/events.txt"}, "w");
  if (write_events_fd == 0) $fatal(1, "cannot open %s/events.txt", case_dir);

  done = 1'b0;
  for (int index = 0; index < WRITE_OPS_MAX && !done; index++) begin
    op = write_op_t'(write_ops[index]);
    if ($isunknown(op)) $fatal(1, "ops.hex ends at line %0d without an end operation", index);
    case (op.code)
      AOP_APB_LOG: adapt_apb_log(index, op.a[11:0]);
      AOP_APB_SUM: adapt_apb_sum(index, op.a[11:0], int'(op.b), longint'(op.c));
      AOP_APB_COPY: adapt_apb_copy(index, op.a[11:0], op.b[11:0]);
      // Sampling phase of the last live read, as the system tests record it
      AOP_PHASE_LOG: system_phase_log();
      default: read_run_op(index, op, done);
    endcase
  end
  if (!done) $fatal(1, "ops.hex has no end operation");

  $fclose(write_events_fd);
  if (read_log_fd != 0) $fclose(read_log_fd);
  if (adapt_log_fd != 0) $fclose(adapt_log_fd);
  if (write_errors != 0 || read_errors != 0) begin
    $error("%s: %0d checks failed", name, write_errors + read_errors);
    $finish;
  end
  pass();
endtask
