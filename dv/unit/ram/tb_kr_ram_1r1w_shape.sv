// Random traffic into one two-port RAM of the given shape. A reference array
// follows every write, and read_data is compared with it on every cycle after
// a read, so that a word that does not hold until the next read is caught too.
module tb_kr_ram_1r1w_shape #(
    parameter  int unsigned WIDTH      = 32,
    parameter  int unsigned DEPTH      = 64,
    parameter  bit          EARLY_ADDR = 1'b0,
    // Random cycles after the first pass that writes every word
    parameter  int unsigned CYCLES     = 2500,
    localparam int unsigned ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  // Testbench processes share their state through blocking assignments
  // verilator lint_off BLKSEQ
  // verilator lint_off PROCASSINIT

  localparam int unsigned ADDR_SPAN = 1 << ADDR_W;
  localparam int unsigned TOTAL_CYCLES = DEPTH + CYCLES;
  localparam int unsigned RECENT = 4;
  localparam int unsigned HOT_WORDS = 4;
  localparam int unsigned SMALL_BANK = 32;
  localparam int unsigned PRINT_LIMIT = 10;

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [ADDR_W-1:0] addr_t;

  // One cycle of planned traffic, with the word that each enable uses
  typedef struct {
    bit    read;
    addr_t read_addr;
    bit    write;
    addr_t write_addr;
    word_t write_data;
  } access_t;

  typedef enum int unsigned {
    MODE_FILL,
    MODE_RANDOM,
    MODE_IDLE,
    MODE_STREAM,
    MODE_COLLIDE,
    MODE_HOT,
    MODE_WALK,
    MODE_DRAIN
  } mode_e;

  string shape;

  initial begin
    shape = $sformatf("%0dx%0d%s", DEPTH, WIDTH, EARLY_ADDR ? " early" : "");
  end

  // Device under test
  logic  write_en;
  addr_t write_addr;
  word_t write_data;
  logic  read_en;
  addr_t read_addr;
  word_t read_data;

  kr_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .EARLY_ADDR(EARLY_ADDR)
  ) u_dut (
      .clk       (clk),
      .write_en  (write_en),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_en   (read_en),
      .read_addr (read_addr),
      .read_data (read_data)
  );

  // Random words and addresses
  localparam int unsigned CHUNKS = (WIDTH + 31) / 32;

  // The last chunk is cut to the word
  function automatic word_t random_word();
    // verilator lint_off UNUSEDSIGNAL
    logic [32*CHUNKS-1:0] bits;
    // verilator lint_on UNUSEDSIGNAL
    for (int unsigned chunk = 0; chunk < CHUNKS; chunk++) begin
      bits[32*chunk+:32] = $urandom();
    end
    return word_t'(bits);
  endfunction

  function automatic bit percent(int unsigned chance);
    return $urandom_range(0, 99) < chance;
  endfunction

  // A tenth of the addresses sit on either side of a 32-word boundary, which
  // is also every 64-word one, or on the last word
  function automatic addr_t pick_address();
    int unsigned boundary;
    if (percent(10)) begin
      if (percent(25)) return addr_t'(DEPTH - 1);
      boundary = SMALL_BANK * $urandom_range(0, (DEPTH - 1) / SMALL_BANK);
      if (boundary > 0 && percent(50)) return addr_t'(boundary - 1);
      return addr_t'(boundary);
    end
    return addr_t'($urandom_range(0, DEPTH - 1));
  endfunction

  // Unused address pins take any value, beyond DEPTH too
  int unsigned idle_beyond = 0;

  function automatic addr_t idle_address();
    int unsigned address;
    address = $urandom_range(0, ADDR_SPAN - 1);
    if (address >= DEPTH) idle_beyond++;
    return addr_t'(address);
  endfunction

  // Traffic plan
  mode_e       mode = MODE_FILL;
  int unsigned mode_left = DEPTH;
  int unsigned read_rate = 50;
  int unsigned write_rate = 100;
  int unsigned planned = 0;
  addr_t       fill_addr = '0;
  addr_t       hot_base = '0;
  addr_t       walk_addr = '0;
  addr_t       recent_writes     [RECENT];

  // Modes take turns, so that every run reaches each of them
  int unsigned mode_turn = 0;

  task automatic start_mode();
    mode_turn++;
    case (mode_turn % 10)
      0, 1, 2: begin
        mode       = MODE_RANDOM;
        read_rate  = $urandom_range(10, 100);
        write_rate = $urandom_range(10, 100);
        mode_left  = $urandom_range(100, 400);
      end
      3: begin
        mode       = MODE_IDLE;
        read_rate  = 0;
        write_rate = 0;
        mode_left  = $urandom_range(1, 40);
      end
      4: begin
        mode       = MODE_STREAM;
        read_rate  = 100;
        write_rate = $urandom_range(0, 60);
        mode_left  = $urandom_range(50, 200);
      end
      5: begin
        mode       = MODE_COLLIDE;
        read_rate  = 80;
        write_rate = 80;
        mode_left  = $urandom_range(50, 200);
      end
      6: begin
        mode       = MODE_HOT;
        read_rate  = 90;
        write_rate = 90;
        hot_base   = pick_address();
        mode_left  = $urandom_range(50, 200);
      end
      7: begin
        mode       = MODE_WALK;
        read_rate  = 100;
        write_rate = 30;
        walk_addr  = pick_address();
        mode_left  = $urandom_range(50, 200);
      end
      8: begin
        mode       = MODE_RANDOM;
        read_rate  = 60;
        write_rate = 0;
        mode_left  = $urandom_range(50, 200);
      end
      default: begin
        mode       = MODE_RANDOM;
        read_rate  = 20;
        write_rate = 90;
        mode_left  = $urandom_range(50, 200);
      end
    endcase
  endtask

  function automatic addr_t hot_address();
    int unsigned address;
    address = int'(hot_base) + $urandom_range(0, HOT_WORDS - 1);
    return addr_t'(address < DEPTH ? address : DEPTH - 1);
  endfunction

  task automatic plan_access(output access_t access);
    if (planned >= TOTAL_CYCLES) begin
      mode = MODE_DRAIN;
    end else if (mode_left == 0) begin
      start_mode();
    end
    if (mode_left > 0) mode_left--;
    planned++;

    access.read       = mode != MODE_DRAIN && percent(read_rate);
    access.write      = mode != MODE_DRAIN && percent(write_rate);
    access.read_addr  = pick_address();
    access.write_addr = pick_address();
    access.write_data = random_word();

    case (mode)
      MODE_FILL: begin
        access.write_addr = fill_addr;
        fill_addr = addr_t'(int'(fill_addr) + 1);
      end
      MODE_COLLIDE: begin
        if (percent(70)) access.read_addr = access.write_addr;
      end
      MODE_HOT: begin
        access.read_addr  = hot_address();
        access.write_addr = hot_address();
      end
      MODE_WALK: begin
        access.read_addr = walk_addr;
        walk_addr = addr_t'((int'(walk_addr) + 1) % DEPTH);
      end
      default: ;
    endcase

    // Read back words written one to four cycles before
    if (mode != MODE_FILL && mode != MODE_COLLIDE && percent(15)) begin
      access.read_addr = recent_writes[$urandom_range(0, RECENT-1)];
    end

    if (access.write) begin
      for (int unsigned index = RECENT - 1; index > 0; index--) begin
        recent_writes[index] = recent_writes[index-1];
      end
      recent_writes[0] = access.write_addr;
    end
  endtask

  // Pins change on the falling edge. With EARLY_ADDR the address pins carry
  // the next cycle's addresses.
  access_t current;
  access_t upcoming;

  initial begin
    foreach (recent_writes[index]) recent_writes[index] = '0;
    upcoming   = '{read: 1'b0, read_addr: '0, write: 1'b0, write_addr: '0, write_data: '0};
    write_en   = 1'b0;
    write_addr = '0;
    write_data = '0;
    read_en    = 1'b0;
    read_addr  = '0;
  end

  task automatic drive_pins();
    access_t addressed;
    current = upcoming;
    plan_access(upcoming);
    addressed = EARLY_ADDR ? upcoming : current;
    write_en   <= current.write;
    write_data <= current.write ? current.write_data : random_word();
    read_en    <= current.read;
    write_addr <= addressed.write ? addressed.write_addr : idle_address();
    read_addr  <= addressed.read ? addressed.read_addr : idle_address();
  endtask

  // Reference, taken from the pins at each rising edge. A read sees the
  // array before the write of the same cycle.
  word_t       reference             [DEPTH];
  bit          written               [DEPTH];
  addr_t       read_addr_q = '0;
  addr_t       write_addr_q = '0;
  bit          read_en_q = 1'b0;
  bit          write_en_q = 1'b0;
  addr_t       write_at_q = '0;
  bit          any_read = 1'b0;
  bit          fresh_read = 1'b0;
  bit          expected_known = 1'b0;
  word_t       expected = '0;
  addr_t       expected_addr = '0;
  word_t       held = '0;

  int unsigned reads = 0;
  int unsigned writes = 0;
  int unsigned collisions = 0;
  int unsigned reads_after_write = 0;
  int unsigned back_to_back = 0;
  int unsigned unwritten_reads = 0;
  int unsigned compares = 0;
  int unsigned hold_compares = 0;

  initial begin
    foreach (written[index]) written[index] = 1'b0;
    errors = 0;
    done   = 1'b0;
  end

  task automatic fail(input string message);
    if (errors < PRINT_LIMIT) $error("%s: %s", shape, message);
    errors++;
  endtask

  always @(posedge clk) begin
    addr_t read_at;
    addr_t write_at;
    read_at      = EARLY_ADDR ? read_addr_q : read_addr;
    write_at     = EARLY_ADDR ? write_addr_q : write_addr;
    read_addr_q  = read_addr;
    write_addr_q = write_addr;

    if (read_en) begin
      reads++;
      if (read_en_q) back_to_back++;
      if (write_en && write_at == read_at) collisions++;
      if (write_en_q && write_at_q == read_at) reads_after_write++;
      if (int'(read_at) >= DEPTH) begin
        fail($sformatf("testbench read word %0d", read_at));
      end else begin
        expected       = reference[read_at];
        expected_known = written[read_at];
        if (!expected_known) unwritten_reads++;
      end
      expected_addr = read_at;
      any_read      = 1'b1;
      fresh_read    = 1'b1;
    end

    if (write_en) begin
      writes++;
      if (int'(write_at) >= DEPTH) begin
        fail($sformatf("testbench wrote word %0d", write_at));
      end else begin
        reference[write_at] = write_data;
        written[write_at]   = 1'b1;
      end
    end

    read_en_q  = read_en;
    write_en_q = write_en;
    write_at_q = write_at;
  end

  // Check on the falling edge, before the pins change. A word never written
  // has no expected value, but it must still hold until the next read.
  always @(negedge clk) begin
    if (any_read) begin
      if (expected_known) begin
        if ($isunknown(read_data)) begin
          fail($sformatf("word %0d read as %h", expected_addr, read_data));
        end else if (read_data !== expected) begin
          fail($sformatf(
               "word %0d read as %h, expected %h%s",
               expected_addr,
               read_data,
               expected,
               fresh_read ? "" : " (held)"
               ));
        end
        compares++;
      end else if (fresh_read) begin
        held = read_data;
      end else if (read_data !== held) begin
        fail($sformatf(
             "unwritten word %0d changed from %h to %h without a read",
             expected_addr,
             held,
             read_data
             ));
      end
      if (!fresh_read) hold_compares++;
      fresh_read = 1'b0;
    end

    if (planned < TOTAL_CYCLES + 3) begin
      drive_pins();
    end else if (!done) begin
      finish_run();
    end
  end

  // A run that missed the cases it is meant to reach fails
  task automatic finish_run();
    if (compares < TOTAL_CYCLES / 4 || collisions < 5 || reads_after_write < 5 ||
        back_to_back < 100 || hold_compares < 100 || (ADDR_SPAN > DEPTH && idle_beyond == 0)) begin
      fail($sformatf(
           "weak run: %0d compares, %0d collisions, %0d reads after write, %0d back to back, %0d held, %0d idle addresses beyond DEPTH",
           compares,
           collisions,
           reads_after_write,
           back_to_back,
           hold_compares,
           idle_beyond
           ));
    end
    $display(
        "%s: %0d reads, %0d writes, %0d compares (%0d held), %0d same-cycle collisions, %0d reads after write, %0d back to back, %0d unwritten, %0d errors",
        shape, reads, writes, compares, hold_compares, collisions, reads_after_write, back_to_back,
        unwritten_reads, errors);
    done = 1'b1;
  endtask

  // verilator lint_on PROCASSINIT
  // verilator lint_on BLKSEQ

endmodule
