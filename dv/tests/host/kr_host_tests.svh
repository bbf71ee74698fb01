// Host interface and sequencer tests, included inside kr_tb

localparam int SECTOR = 4714;
localparam int CPL_TIMEOUT = 60000;
localparam int READY_MARGIN = 1200;
// Completion FIFO plus the beat held in the port's output register
localparam int CPL_FIFO_BEATS = 17;
localparam int CMD_FIFO_BEATS = 16;

localparam logic [3:0] BAD_OPCODE_0 = 4'h0;
localparam logic [11:0] REG_ADAPT_CTRL = 12'h800;
localparam logic [11:0] REG_ADAPT_STATUS = 12'h804;
localparam logic [11:0] REG_ERR_HIST0 = 12'h900;
localparam logic [11:0] ADAPT_HOLES[6] = '{12'h814, 12'h8FC, 12'h940, 12'hA48, 12'hFFC, 12'h8FE};
localparam logic [31:0] ERR_BAD_HALT = (32'h1 << ERR_BAD_COMMAND) | (32'h1 << ERR_HALTED);

function automatic bit host_test_exists(input string name);
  case (name)
    "host_regs", "host_bad_cmd", "host_write_gate", "host_queue_full", "host_queue_depth",
        "host_reset_host",
        "host_reset_channel", "host_reset_phase", "host_cut_output", "host_random",
        "host_reset_short", "host_stop_write", "host_stop_idle", "host_reset_gate",
        "host_reset_irq":
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

task automatic run_host_test(input string name);
  case (name)
    "host_regs": test_host_regs();
    "host_bad_cmd": test_host_bad_cmd();
    "host_write_gate": test_host_write_gate();
    "host_queue_full": test_host_queue_full();
    "host_queue_depth": test_host_queue_depth();
    "host_reset_host": test_host_reset_host();
    "host_reset_channel": test_host_reset_channel();
    "host_reset_phase": test_host_reset_phase();
    "host_cut_output": test_host_cut_output();
    "host_random": test_host_random();
    "host_reset_short": test_host_reset_short();
    "host_stop_write": test_host_stop_write();
    "host_stop_idle": test_host_stop_idle();
    "host_reset_gate": test_host_reset_gate();
    "host_reset_irq": test_host_reset_irq();
    default: $fatal(1, "no host test named %s", name);
  endcase
  pass();
endtask

//----------------------------------------------------------------------------
// Register helpers
//----------------------------------------------------------------------------

task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
  logic err;
  apb_read(addr, data, err);
  if (err !== 1'b0) tb_error($sformatf("read 0x%03h: PSLVERR=%b, expected 0", addr, err));
endtask

task automatic reg_write_strb(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb);
  logic err;
  apb_write(addr, data, strb, err);
  if (err !== 1'b0)
    tb_error($sformatf("write 0x%03h=0x%08h strb %b: PSLVERR=%b, expected 0", addr, data, strb, err
             ));
endtask

task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
  reg_write_strb(addr, data, 4'hF);
endtask

task automatic reg_expect_mask(input logic [11:0] addr, input logic [31:0] expected,
                               input logic [31:0] mask, input string what);
  logic [31:0] data;
  reg_read(addr, data);
  if ((data & mask) !== (expected & mask))
    tb_error(
        $sformatf(
        "%s: 0x%03h read 0x%08h, expected 0x%08h (mask 0x%08h)", what, addr, data, expected, mask));
endtask

task automatic reg_expect(input logic [11:0] addr, input logic [31:0] expected, input string what);
  reg_expect_mask(addr, expected, 32'hFFFF_FFFF, what);
endtask

task automatic expect_slverr(input bit write, input logic [11:0] addr, input string what);
  // verilator lint_off UNUSEDSIGNAL
  // read data of a refused access is meaningless
  logic [31:0] data;
  // verilator lint_on UNUSEDSIGNAL
  logic err;
  if (write) apb_write(addr, $urandom(), 4'($urandom()), err);
  else apb_read(addr, data, err);
  if (err !== 1'b1)
    tb_error(
        $sformatf(
        "%s: %s of 0x%03h gave PSLVERR=%b, expected 1", what, write ? "write" : "read", addr, err));
endtask

task automatic clear_errors();
  reg_write_strb(REG_ERR_STATUS, 32'hFF, 4'h1);
endtask

task automatic queue_restart();
  reg_write(REG_CH_CTRL, 32'h1);
  reg_expect_mask(REG_CH_STATUS, 32'h0, 32'h1, "CH_STATUS.halted after QUEUE_RESTART");
endtask

// Clear the error bits and end a halt
task automatic recover();
  clear_errors();
  queue_restart();
  reg_expect(REG_ERR_STATUS, 32'h0, "ERR_STATUS after clearing");
endtask

function automatic logic adapt_listed(input logic [11:0] addr);
  return (addr >= 12'h800 && addr <= 12'h810) || (addr >= 12'h900 && addr < 12'h940) ||
      (addr >= 12'hA00 && addr <= 12'hA44) || (addr >= 12'hB00 && addr < 12'hC00);
endfunction

function automatic logic [31:0] profile_reset(input int offset);
  if (offset < 'h40) return 32'(FIR_NOMINAL_TAPS[FIR_TAPS-FIR_TAPS_MIN][offset/4]);
  case (offset)
    'h40: return 32'hE000_2010;
    'h44: return 32'hF0;
    'h48: return 32'h0040_6100;
    'h4C: return 32'h8;
    'h50: return 32'h0080_6495;
    'h54: return 32'h0400_00E8;
    'h58: return 32'h0008_0864;
    'h64: return 32'h20;
    'h68: return 32'h443;
    default: return 32'h0;
  endcase
endfunction

// Bits that hold a field; the others are taken to read as zero
function automatic logic [31:0] profile_mask(input int offset);
  if (offset < 'h40) return 32'h3FF;
  case (offset)
    'h40: return 32'hFFFF_FFFF;
    'h44: return 32'hFF;
    'h48: return 32'h007F_FFFF;
    'h4C: return 32'hF;
    'h50: return 32'h0FFF_FFFF;
    'h54: return 32'h0FFF_00FF;
    'h58: return 32'h00FF_FF7F;
    'h5C, 'h60: return 32'h00FF_FFFF;
    'h64: return 32'hFF;
    'h68: return 32'h773;
    default: return 32'h0;
  endcase
endfunction

function automatic logic [31:0] strb_mask(input logic [3:0] strb);
  return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
endfunction

//----------------------------------------------------------------------------
// Command and completion helpers
//----------------------------------------------------------------------------

longint unsigned last_cpl_cycle;

function automatic logic [47:0] random_lba();
  return {16'($urandom()), 32'($urandom())};
endfunction

function automatic logic [127:0] random_beat();
  return {$urandom(), $urandom(), $urandom(), $urandom()};
endfunction

function automatic void push_write_beats(input int count, input bit close);
  for (int i = 0; i < count; i++) cmd_push(random_beat(), close && (i == count - 1));
endfunction

function automatic void push_write(input logic [15:0] id, input logic [47:0] lba,
                                   input logic [2:0] zone);
  cmd_push_desc(OP_WRITE, 1'b0, zone, id, lba);
  push_write_beats(USER_BEATS, 1'b1);
endfunction

function automatic void push_read(input logic [15:0] id, input logic [47:0] lba);
  cmd_push_desc(OP_READ, 1'b0, 3'($urandom()), id, lba);
endfunction

// Kinds of refused packets; returns the opcode field the completion must carry
localparam int BAD_KINDS = 14;

function automatic string bad_kind_name(input int kind);
  case (kind)
    0: return "opcode 0";
    1: return "opcode 4 to 15";
    2: return "READ with bit 7:5 set";
    3: return "READ with bit 15:11 set";
    4: return "READ with bit 127:80 set";
    5: return "WRITE with a reserved bit set";
    6: return "REDECODE with a reserved bit set";
    7: return "capture flag on WRITE";
    8: return "capture flag on REDECODE";
    9: return "READ without tlast";
    10: return "REDECODE without tlast";
    11: return "WRITE with early tlast";
    12: return "WRITE without tlast on beat 257";
    default: return "opcode 0 on a long packet";
  endcase
endfunction

function automatic int reserved_bit(input int field);
  case (field)
    0: return $urandom_range(7, 5);
    1: return $urandom_range(15, 11);
    default: return $urandom_range(127, 80);
  endcase
endfunction

function automatic logic [3:0] push_bad(input int kind, input logic [15:0] id,
                                        input logic [47:0] lba);
  logic [127:0] desc;
  logic [  3:0] opcode;
  case (kind)
    0, 13: opcode = 4'h0;
    1: opcode = 4'($urandom_range(15, 4));
    2, 3, 4, 9: opcode = OP_READ;
    5, 7, 11, 12: opcode = OP_WRITE;
    default: opcode = OP_REDECODE;
  endcase
  desc = desc_beat(opcode, 1'b0, 3'($urandom()), id, lba);
  case (kind)
    2: desc[reserved_bit(0)] = 1'b1;
    3: desc[reserved_bit(1)] = 1'b1;
    4: desc[reserved_bit(2)] = 1'b1;
    5, 6: desc[reserved_bit($urandom_range(2, 0))] = 1'b1;
    7, 8: desc[4] = 1'b1;
    default: ;
  endcase
  case (kind)
    0, 1, 2, 3, 4, 6, 8: cmd_push(desc, 1'b1);
    5, 7: begin
      cmd_push(desc, 1'b0);
      push_write_beats(USER_BEATS, 1'b1);
    end
    9, 10, 13: begin
      cmd_push(desc, 1'b0);
      push_write_beats($urandom_range(4, 1), 1'b1);
    end
    11: begin
      // tlast anywhere from the descriptor to beat 256
      int beats;
      beats = $urandom_range(USER_BEATS - 1, 0);
      cmd_push(desc, beats == 0);
      if (beats != 0) push_write_beats(beats, 1'b1);
    end
    default: begin
      cmd_push(desc, 1'b0);
      push_write_beats(USER_BEATS, 1'b0);
      push_write_beats($urandom_range(3, 1), 1'b1);
    end
  endcase
  return (kind == 0 || kind == 1 || kind == 13) ? 4'h0 : opcode;
endfunction

function automatic string status_name(input logic [3:0] status);
  status_e value;
  value = status_e'(status);
  return (status <= ST_FLUSHED) ? value.name() : $sformatf("code %0d", status);
endfunction

// Status-only completion: one beat, no tuser, every field as commanded.
// Iterations, mark and erasures are taken as zero for anything but a read.
function automatic void check_status_pkt(input cpl_pkt_t p, input logic [15:0] id,
                                         input logic [3:0] opcode, input logic [3:0] status,
                                         input logic [47:0] lba, input string what);
  logic [127:0] beat;
  if (p.beats.size() != 1) begin
    tb_error($sformatf(
             "%s: completion of %0d beats, expected a status beat alone", what, p.beats.size()));
    if (p.beats.size() == 0) return;
  end
  if (p.tuser_last) tb_error($sformatf("%s: completion closed with tuser set", what));
  beat = p.beats[0];
  if (beat[15:0] !== id || beat[19:16] !== opcode || beat[23:20] !== status ||
      beat[63:24] !== '0 || beat[111:64] !== lba || beat[127:112] !== '0)
    tb_error({
             $sformatf(
                 "%s: completion id 0x%04h opcode %0d %s lba 0x%012h other 0x%010h/0x%04h",
                 what,
                 beat[15:0],
                 beat[19:16],
                 status_name(
                     beat[23:20]
                 ),
                 beat[111:64],
                 beat[63:24],
                 beat[127:112]
             ),
             $sformatf(
                 ", expected id 0x%04h opcode %0d %s lba 0x%012h and zeros",
                 id,
                 opcode,
                 status_name(
                     status
                 ),
                 lba
             )
             });
endfunction

task automatic expect_status(input logic [15:0] id, input logic [3:0] opcode,
                             input logic [3:0] status, input logic [47:0] lba, input string what);
  cpl_pkt_t p;
  cpl_get(p, CPL_TIMEOUT);
  last_cpl_cycle = p.at_ch_cycle;
  check_status_pkt(p, id, opcode, status, lba, what);
endtask

task automatic expect_no_completion(input int cycles, input string what);
  wait_ch(cycles);
  if (cpl_packets.size() != 0)
    tb_error($sformatf(
             "%s: unexpected completion id 0x%04h status %s",
             what,
             cpl_packets[0].beats[0][15:0],
             status_name(
                 cpl_packets[0].beats[0][23:20]
             )
             ));
endtask

// The codeword of the last WRITE pushed is ready once its data is in
task automatic wait_write_ready();
  cmd_idle();
  wait_ch(READY_MARGIN);
endtask

// A full-length write with its completion, checked against the sector end
task automatic write_sector_ok(input logic [15:0] id, input logic [47:0] lba, input string what);
  longint unsigned rise;
  push_write(id, lba, 3'($urandom()));
  wait_write_ready();
  rise = ch_cycle;
  write_gate_for(SECTOR);
  expect_status(id, OP_WRITE, ST_OK, lba, what);
  if (last_cpl_cycle < rise + longint'(SECTOR))
    tb_error($sformatf(
             "%s: completion at cycle %0d, before the sector ends at %0d",
             what,
             last_cpl_cycle,
             rise + longint'(SECTOR)
             ));
endtask

task automatic expect_nrz_quiet(input int cycles, input string what);
  repeat (cycles) begin
    @(negedge clk_ch);
    if (write_nrz !== '0 || write_precomp !== '0)
      tb_error($sformatf(
               "%s: write outputs nrz=%h precomp=%h, expected zero", what, write_nrz, write_precomp
               ));
  end
endtask

//----------------------------------------------------------------------------
// Register reset values and access
//----------------------------------------------------------------------------

task automatic test_host_regs();
  logic [31:0] shadow[logic [11:0]];
  logic [31:0] mask[logic [11:0]];
  logic [11:0] rw_addrs[$];
  logic [11:0] ro_addrs[$];
  logic [11:0] addr;
  logic [31:0] data;
  logic [3:0] strb;
  logic [47:0] lba;

  // Host domain reset values and timing
  reg_expect(REG_ID, BLOCK_ID, "ID");
  if (apb_wait_states != 1)
    tb_error($sformatf("host register read took %0d wait states, expected 1", apb_wait_states));
  reg_expect(REG_HOST_STATUS, 0, "HOST_STATUS reset");
  reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS reset");
  reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE reset");
  reg_expect(REG_CNT_CMD, 0, "CNT_CMD reset");
  reg_expect(REG_CNT_CPL, 0, "CNT_CPL reset");
  reg_expect(REG_CNT_IN_DROP, 0, "CNT_IN_DROP reset");
  reg_expect(REG_CNT_OUT_CUT, 0, "CNT_OUT_CUT reset");
  if (irq !== 1'b0) tb_error($sformatf("irq=%b after reset", irq));

  // Channel domain reset values
  reg_expect(REG_CH_CTRL, 0, "CH_CTRL reset");
  reg_expect(REG_CH_STATUS, 0, "CH_STATUS reset");
  reg_expect(REG_ERR_STATUS, 0, "ERR_STATUS reset");
  reg_expect(REG_DRIVE_KEY_LO, 0, "DRIVE_KEY_LO reset");
  reg_expect(REG_DRIVE_KEY_HI, 0, "DRIVE_KEY_HI reset");
  reg_expect(REG_CNT_GATE_IGNORED, 0, "CNT_GATE_IGNORED reset");
  reg_expect(REG_CNT_FLUSHED, 0, "CNT_FLUSHED reset");
  reg_expect(REG_CNT_EPOCH_DROP, 0, "CNT_EPOCH_DROP reset");
  reg_expect(REG_CNT_SECTORS, 0, "CNT_SECTORS reset");

  // Every word of the eight profiles
  for (int zone = 0; zone < ZONES; zone++) begin
    for (int offset = 0; offset <= 'h68; offset += 4) begin
      addr = PROFILE_BASE + 12'(zone * PROFILE_STRIDE + offset);
      reg_expect(addr, profile_reset(offset), $sformatf("PROFILE%0d+0x%02h reset", zone, offset));
      rw_addrs.push_back(addr);
      shadow[addr] = profile_reset(offset);
      mask[addr]   = profile_mask(offset);
    end
  end

  // IRQ_ENABLE holds bits 4:0 in byte 0
  reg_write_strb(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'hE);
  reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after a write without byte 0");
  reg_write_strb(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'h1);
  reg_expect(REG_IRQ_ENABLE, 32'h1F, "IRQ_ENABLE after writing ones");
  reg_write_strb(REG_IRQ_ENABLE, 32'h0, 4'h0);
  reg_expect(REG_IRQ_ENABLE, 32'h1F, "IRQ_ENABLE after a write with no strobes");
  reg_write(REG_IRQ_ENABLE, 32'h0);
  reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after writing zero");

  // Random data and strobes on every RW channel word, then read back
  rw_addrs.push_back(REG_DRIVE_KEY_LO);
  rw_addrs.push_back(REG_DRIVE_KEY_HI);
  shadow[REG_DRIVE_KEY_LO] = 0;
  shadow[REG_DRIVE_KEY_HI] = 0;
  mask[REG_DRIVE_KEY_LO]   = 32'hFFFF_FFFF;
  mask[REG_DRIVE_KEY_HI]   = 32'hFFFF_FFFF;
  repeat (2) begin
    rw_addrs.shuffle();
    foreach (rw_addrs[i]) begin
      addr = rw_addrs[i];
      data = $urandom();
      strb = 4'($urandom());
      reg_write_strb(addr, data, strb);
      shadow[addr] = (shadow[addr] & ~strb_mask(strb)) | (data & strb_mask(strb) & mask[addr]);
    end
  end
  foreach (rw_addrs[i])
    reg_expect(rw_addrs[i], shadow[rw_addrs[i]], "RW word after random strobed writes");

  // Read-only registers ignore writes without an error
  ro_addrs = '{
      REG_ID,
      REG_HOST_STATUS,
      REG_CNT_CMD,
      REG_CNT_CPL,
      REG_CNT_IN_DROP,
      REG_CNT_OUT_CUT,
      REG_CH_STATUS,
      REG_CNT_GATE_IGNORED,
      REG_CNT_FLUSHED,
      REG_CNT_EPOCH_DROP,
      REG_CNT_SECTORS
  };
  foreach (ro_addrs[i]) reg_write(ro_addrs[i], $urandom());
  reg_expect(REG_ID, BLOCK_ID, "ID after a write");
  for (int i = 1; i < ro_addrs.size(); i++)
    reg_expect(ro_addrs[i], 0, "read-only register after a write");

  // CH_CTRL is write-only, and QUEUE_RESTART without a halt does nothing
  reg_write(REG_CH_CTRL, 32'hFFFF_FFFE);
  reg_expect(REG_CH_CTRL, 0, "CH_CTRL read");
  reg_write(REG_CH_CTRL, 32'h1);
  reg_expect(REG_CH_CTRL, 0, "CH_CTRL read after QUEUE_RESTART");
  reg_expect(REG_CH_STATUS, 0, "CH_STATUS after QUEUE_RESTART without a halt");

  // Sector pulses
  repeat (5) begin
    sector_pulse();
    wait_ch($urandom_range(10, 1));
  end
  reg_expect(REG_CNT_SECTORS, 5, "CNT_SECTORS after five pulses");

  // A refused packet sets ERR_STATUS and both interrupt events
  reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_CH_ERROR);
  lba = random_lba();
  cmd_push_desc(BAD_OPCODE_0, 1'b0, 3'h0, 16'h00A1, lba);
  expect_status(16'h00A1, 4'h0, ST_BAD_COMMAND, lba, "opcode 0");
  wait_host(20);
  reg_expect(REG_ERR_STATUS, ERR_BAD_HALT, "ERR_STATUS after a refused packet");
  reg_expect(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS after a refused packet");
  reg_expect_mask(REG_CH_STATUS, 32'h1, 32'h1, "CH_STATUS.halted after a refused packet");
  reg_expect(REG_CNT_CMD, 1, "CNT_CMD");
  reg_expect(REG_CNT_CPL, 1, "CNT_CPL");
  if (irq !== 1'b1) tb_error($sformatf("irq=%b with CH_ERROR pending and enabled", irq));

  // Write-one-to-clear under byte strobes
  reg_write_strb(REG_ERR_STATUS, 32'hFFFF_FFFF, 4'hE);
  reg_expect(REG_ERR_STATUS, ERR_BAD_HALT, "ERR_STATUS after ones without byte 0");
  reg_write_strb(REG_ERR_STATUS, 32'h1 << ERR_BAD_COMMAND, 4'h1);
  reg_expect(REG_ERR_STATUS, 32'h1 << ERR_HALTED, "ERR_STATUS after clearing BAD_COMMAND");
  reg_write_strb(REG_ERR_STATUS, 32'hFF, 4'h1);
  reg_expect(REG_ERR_STATUS, 0, "ERR_STATUS after clearing all");
  reg_write_strb(REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'hE);
  reg_expect(REG_IRQ_STATUS, 32'h3, "IRQ_STATUS after ones without byte 0");
  reg_write_strb(REG_IRQ_STATUS, 32'h1, 4'h1);
  reg_expect(REG_IRQ_STATUS, 32'h2, "IRQ_STATUS after clearing CPL");
  wait_host(3);
  if (irq !== 1'b1) tb_error("irq dropped while CH_ERROR is still pending");
  reg_write_strb(REG_IRQ_STATUS, 32'h2, 4'h1);
  reg_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS after clearing CH_ERROR");
  wait_host(3);
  if (irq !== 1'b0) tb_error($sformatf("irq=%b with nothing pending", irq));

  // The halt lasts until QUEUE_RESTART
  reg_expect_mask(REG_CH_STATUS, 32'h1, 32'h1, "CH_STATUS.halted before restart");
  queue_restart();

  // Unaligned addresses
  foreach (rw_addrs[i]) begin
    if ($urandom_range(7, 0) != 0) continue;
    for (int k = 1; k < 4; k++) begin
      expect_slverr(1'b0, rw_addrs[i] + 12'(k), "unaligned read");
      expect_slverr(1'b1, rw_addrs[i] + 12'(k), "unaligned write");
    end
  end
  for (int k = 1; k < 4; k++) begin
    expect_slverr(1'b0, REG_ID + 12'(k), "unaligned read");
    expect_slverr(1'b1, REG_IRQ_ENABLE + 12'(k), "unaligned write");
    expect_slverr(1'b1, REG_DRIVE_KEY_LO + 12'(k), "unaligned write");
    expect_slverr(1'b1, REG_ERR_STATUS + 12'(k), "unaligned write");
  end

  // Zone frequencies: zero after reset, bits 17:0 and KNOWN (bit 31) only,
  // under byte strobes, one word per zone
  for (int zone = 0; zone < ZONES; zone++)
    reg_expect(REG_ZONE_FREQ + 12'(4 * zone), 0, "ZONE_FREQ after reset");
  reg_write(REG_ZONE_FREQ + 12'h8, 32'hFFFF_FFFF);
  reg_expect(REG_ZONE_FREQ + 12'h8, 32'h8003_FFFF, "ZONE_FREQ after all ones");
  reg_write_strb(REG_ZONE_FREQ + 12'h8, 32'h0000_1200, 4'h2);
  reg_expect(REG_ZONE_FREQ + 12'h8, 32'h8003_12FF, "ZONE_FREQ after a byte 1 write");
  reg_write_strb(REG_ZONE_FREQ + 12'h8, 32'h0, 4'h8);
  reg_expect(REG_ZONE_FREQ + 12'h8, 32'h0003_12FF, "ZONE_FREQ after clearing KNOWN");
  reg_expect(REG_ZONE_FREQ + 12'h4, 0, "ZONE_FREQ of the zone beside");
  reg_expect(REG_ZONE_FREQ + 12'hC, 0, "ZONE_FREQ of the zone beside");
  reg_write(REG_ZONE_FREQ + 12'h8, 32'h0);

  // Unmapped host and channel words
  for (int a = 'h020; a < 'h100; a += 4) begin
    expect_slverr(1'b0, 12'(a), "unmapped host read");
    expect_slverr(1'b1, 12'(a), "unmapped host write");
  end
  for (int a = 'h124; a < 'h400; a += 4) begin
    if (a >= REG_ZONE_FREQ && a < REG_ZONE_FREQ_END) continue;
    expect_slverr(1'b0, 12'(a), "unmapped channel read");
    if (a < 'h140 || $urandom_range(7, 0) == 0)
      expect_slverr(1'b1, 12'(a), "unmapped channel write");
  end
  for (int zone = 0; zone < ZONES; zone++) begin
    for (int offset = 'h6C; offset < 'h80; offset += 4) begin
      addr = PROFILE_BASE + 12'(zone * PROFILE_STRIDE + offset);
      expect_slverr(1'b0, addr, "profile hole read");
      expect_slverr(1'b1, addr, "profile hole write");
    end
  end

  // Adaptation and statistics words
  reg_write(REG_ADAPT_CTRL, 32'h0);
  reg_expect(REG_ADAPT_CTRL, 0, "ADAPT_CTRL read");
  reg_expect(REG_ADAPT_STATUS, 0, "ADAPT_STATUS reset");
  reg_write(REG_ADAPT_STATUS, $urandom());
  reg_expect(REG_ADAPT_STATUS, 0, "ADAPT_STATUS after a write");
  for (int bin = 0; bin < 16; bin++) begin
    addr = REG_ERR_HIST0 + 12'(4 * bin);
    reg_expect(addr, 0, $sformatf("ERR_HIST%0d reset", bin));
    reg_write(addr, $urandom());
    reg_expect(addr, 0, $sformatf("ERR_HIST%0d after a write", bin));
  end

  // Unlisted words of the adaptation range
  foreach (ADAPT_HOLES[i]) begin
    expect_slverr(1'b0, ADAPT_HOLES[i], "unlisted adaptation read");
    expect_slverr(1'b1, ADAPT_HOLES[i], "unlisted adaptation write");
  end
  repeat (48) begin
    do
    addr = 12'($urandom_range('hFFF, 'h808));
    while (addr[1:0] == 2'b00 && adapt_listed(addr));
    expect_slverr(1'($urandom_range(1, 0)), addr, "unlisted adaptation access");
  end

  // Refused writes changed nothing
  foreach (rw_addrs[i])
    reg_expect(rw_addrs[i], shadow[rw_addrs[i]], "RW word after refused accesses");
  reg_expect(REG_IRQ_ENABLE, 32'h1 << IRQ_CH_ERROR, "IRQ_ENABLE after refused accesses");
  reg_expect(REG_ERR_STATUS, 32'h0, "ERR_STATUS after refused accesses");
  reg_expect(REG_CH_STATUS, 32'h0, "CH_STATUS after refused accesses");
endtask

//----------------------------------------------------------------------------
// Refused commands and the halt that follows
//----------------------------------------------------------------------------

task automatic test_host_bad_cmd();
  logic [15:0] id;
  logic [47:0] lba;
  logic [47:0] read_lba;
  logic [47:0] write_lba;
  logic [3:0] opcode;
  int flushed;
  int packets;
  int kinds[$];

  for (int kind = 0; kind < BAD_KINDS; kind++) kinds.push_back(kind);
  // Each reserved field of a READ, and more than one early tlast
  kinds.push_back(4);
  kinds.push_back(5);
  kinds.push_back(11);
  kinds.push_back(12);

  flushed = 0;
  packets = 0;
  foreach (kinds[i]) begin
    string what;
    what = bad_kind_name(kinds[i]);
    id = 16'h0B00 + 16'(i);
    lba = random_lba();
    read_lba = random_lba();
    write_lba = random_lba();
    opcode = push_bad(kinds[i], id, lba);
    push_read(id + 16'h0100, read_lba);
    push_write(id + 16'h0200, write_lba, 3'($urandom()));
    packets += 3;
    expect_status(id, opcode, ST_BAD_COMMAND, lba, what);
    expect_status(id + 16'h0100, OP_READ, ST_FLUSHED, read_lba, {"READ after ", what});
    expect_status(id + 16'h0200, OP_WRITE, ST_FLUSHED, write_lba, {"WRITE after ", what});
    flushed += 2;
    cmd_idle();
    reg_expect(REG_ERR_STATUS, ERR_BAD_HALT, {"ERR_STATUS after ", what});
    reg_expect_mask(REG_CH_STATUS, 32'h1, 32'h1, {"CH_STATUS.halted after ", what});
    reg_expect(REG_CNT_FLUSHED, flushed, {"CNT_FLUSHED after ", what});
    recover();
  end

  // Normal operation after the last restart
  write_sector_ok(16'h0BF0, random_lba(), "WRITE after the refused packets");
  packets++;
  reg_expect(REG_ERR_STATUS, 0, "ERR_STATUS after a good write");
  reg_expect(REG_CNT_CMD, packets, "CNT_CMD");
  reg_expect(REG_CNT_CPL, packets, "CNT_CPL");
  reg_expect(REG_CNT_GATE_IGNORED, 0, "CNT_GATE_IGNORED");
endtask

//----------------------------------------------------------------------------
// Write gates, underrun, short gates and the halt after an ignored gate
//----------------------------------------------------------------------------

task automatic test_host_write_gate();
  logic [47:0] lba;
  logic [47:0] lba2;
  logic [47:0] lba3;
  int ignored;
  int flushed;
  longint unsigned fall;

  ignored = 0;
  flushed = 0;

  // Full sector, with CH_STATUS.writing in the middle of it
  lba = random_lba();
  push_write(16'h0301, lba, 3'h2);
  wait_write_ready();
  fork
    write_gate_for(SECTOR);
    begin
      wait_ch(2000);
      reg_expect_mask(REG_CH_STATUS, 32'h1 << 13, 32'h1 << 13, "CH_STATUS.writing mid-sector");
    end
  join
  expect_status(16'h0301, OP_WRITE, ST_OK, lba, "full write gate");
  if (last_cpl_cycle < wgate_rise_cycle + longint'(SECTOR))
    tb_error($sformatf(
             "write completed at cycle %0d, before its sector ends at %0d",
             last_cpl_cycle,
             wgate_rise_cycle + longint'(SECTOR)
             ));
  reg_expect(REG_ERR_STATUS, 0, "ERR_STATUS after a good write");

  // Gate falls one cycle before the last sector cycle
  lba = random_lba();
  push_write(16'h0302, lba, 3'h0);
  wait_write_ready();
  write_gate_for(SECTOR - 1);
  fall = ch_cycle;
  expect_status(16'h0302, OP_WRITE, ST_WRITE_SHORT, lba, "gate of SECTOR-1 cycles");
  if (last_cpl_cycle < fall) tb_error("WRITE_SHORT completion came before the gate fell");
  reg_expect(REG_ERR_STATUS, 32'h1 << ERR_WRITE_SHORT, "ERR_STATUS after WRITE_SHORT");
  reg_expect_mask(REG_CH_STATUS, 32'h0, 32'h1, "CH_STATUS.halted after WRITE_SHORT");
  clear_errors();

  // Gate falls early
  lba = random_lba();
  push_write(16'h0303, lba, 3'h7);
  wait_write_ready();
  write_gate_for($urandom_range(3000, 200));
  fall = ch_cycle;
  expect_status(16'h0303, OP_WRITE, ST_WRITE_SHORT, lba, "early gate fall");
  if (last_cpl_cycle < fall) tb_error("WRITE_SHORT completion came before the gate fell");
  clear_errors();

  // Gate while the codeword is still missing its data
  lba = random_lba();
  cmd_push_desc(OP_WRITE, 1'b0, 3'h1, 16'h0304, lba);
  push_write_beats(32, 1'b0);
  cmd_idle();
  wait_ch(200);
  fork
    write_gate_for(SECTOR);
    begin
      wait_ch(40);
      push_write_beats(USER_BEATS - 32, 1'b1);
    end
  join
  expect_status(16'h0304, OP_WRITE, ST_WRITE_UNDERRUN, lba, "gate before the codeword");
  cmd_idle();
  reg_expect(REG_ERR_STATUS, 32'h1 << ERR_WRITE_UNDERRUN, "ERR_STATUS after WRITE_UNDERRUN");
  reg_expect_mask(REG_CH_STATUS, 32'h0, 32'h1, "CH_STATUS.halted after WRITE_UNDERRUN");
  clear_errors();
  write_sector_ok(16'h0305, random_lba(), "write after an underrun");

  // Gate with an empty queue halts the queue
  fork
    write_gate_for(300);
    expect_nrz_quiet(320, "ignored gate");
  join
  ignored++;
  wait_ch(50);
  reg_expect(REG_ERR_STATUS, (32'h1 << ERR_GATE_EMPTY) | (32'h1 << ERR_HALTED),
             "ERR_STATUS after a gate on an empty queue");
  reg_expect(REG_CNT_GATE_IGNORED, ignored, "CNT_GATE_IGNORED after the first ignored gate");
  reg_expect_mask(REG_CH_STATUS, 32'h1, 32'h1, "CH_STATUS.halted after an ignored gate");
  clear_errors();

  // Later gates are counted and raise nothing, and new commands flush
  lba  = random_lba();
  lba2 = random_lba();
  lba3 = random_lba();
  push_write(16'h0310, lba, 3'h0);
  push_read(16'h0311, lba2);
  push_write(16'h0312, lba3, 3'h0);
  wait_write_ready();
  repeat (3) begin
    fork
      write_gate_for($urandom_range(SECTOR + 100, 100));
      expect_nrz_quiet(100, "gate while halted");
    join
    ignored++;
    wait_ch(30);
  end
  read_gate_for(200);
  ignored++;
  wait_ch(50);
  expect_status(16'h0310, OP_WRITE, ST_FLUSHED, lba, "WRITE while halted");
  expect_status(16'h0311, OP_READ, ST_FLUSHED, lba2, "READ while halted");
  expect_status(16'h0312, OP_WRITE, ST_FLUSHED, lba3, "WRITE while halted");
  flushed += 3;
  reg_expect(REG_CNT_GATE_IGNORED, ignored, "CNT_GATE_IGNORED while halted");
  reg_expect(REG_CNT_FLUSHED, flushed, "CNT_FLUSHED while halted");
  reg_expect(REG_ERR_STATUS, 0, "ERR_STATUS after gates while halted");
  queue_restart();
  write_sector_ok(16'h0313, random_lba(), "write after QUEUE_RESTART");

  // Write gate with a READ at the head flushes everything queued
  lba  = random_lba();
  lba2 = random_lba();
  push_read(16'h0320, lba);
  push_write(16'h0321, lba2, 3'h3);
  wait_write_ready();
  write_gate_for(SECTOR);
  ignored++;
  expect_status(16'h0320, OP_READ, ST_FLUSHED, lba, "READ at the head of a write gate");
  expect_status(16'h0321, OP_WRITE, ST_FLUSHED, lba2, "WRITE behind a READ");
  flushed += 2;
  reg_expect(REG_ERR_STATUS, (32'h1 << ERR_GATE_TYPE) | (32'h1 << ERR_HALTED),
             "ERR_STATUS after a write gate on a READ");
  recover();

  // Read gate with a WRITE at the head
  lba = random_lba();
  push_write(16'h0330, lba, 3'h4);
  wait_write_ready();
  read_gate_for(500);
  ignored++;
  expect_status(16'h0330, OP_WRITE, ST_FLUSHED, lba, "WRITE at the head of a read gate");
  flushed++;
  reg_expect(REG_ERR_STATUS, (32'h1 << ERR_GATE_TYPE) | (32'h1 << ERR_HALTED),
             "ERR_STATUS after a read gate on a WRITE");
  recover();

  // Read gate with an empty queue
  read_gate_for(500);
  ignored++;
  wait_ch(50);
  reg_expect(REG_ERR_STATUS, (32'h1 << ERR_GATE_EMPTY) | (32'h1 << ERR_HALTED),
             "ERR_STATUS after a read gate on an empty queue");
  reg_expect(REG_CNT_GATE_IGNORED, ignored, "CNT_GATE_IGNORED");
  reg_expect(REG_CNT_FLUSHED, flushed, "CNT_FLUSHED");
  recover();

  // Both gates rise together
  lba = random_lba();
  push_write(16'h0340, lba, 3'h5);
  wait_write_ready();
  fork
    write_gate_for(SECTOR);
    read_gate_for(600);
  join
  expect_status(16'h0340, OP_WRITE, ST_FLUSHED, lba, "WRITE at the head of both gates");
  flushed++;
  reg_expect(REG_ERR_STATUS, (32'h1 << ERR_GATE_CONFLICT) | (32'h1 << ERR_HALTED),
             "ERR_STATUS after both gates together");
  reg_expect(REG_CNT_FLUSHED, flushed, "CNT_FLUSHED");
  ignored += 2;
  reg_expect(REG_CNT_GATE_IGNORED, ignored, "CNT_GATE_IGNORED after both gates together");
  recover();

  write_sector_ok(16'h0350, random_lba(), "write after the last restart");
  reg_expect(REG_ERR_STATUS, 0, "ERR_STATUS at the end");
  expect_no_completion(200, "end of test");
endtask

//----------------------------------------------------------------------------
// Queue full under output backpressure
//----------------------------------------------------------------------------

task automatic test_host_queue_full();
  localparam int STARTED = CPL_FIFO_BEATS + CMD_QUEUE_DEPTH;
  logic [47:0] lba[int];
  int taken_before;

  cpl_hold(1'b1);

  // Written sectors fill the completion FIFO, then the queue
  for (int i = 0; i < STARTED; i++) begin
    lba[i] = random_lba();
    push_write(16'h0400 + 16'(i), lba[i], 3'($urandom()));
    wait_write_ready();
    write_gate_for(SECTOR);
    wait_ch(100);
  end
  if (cpl_packets.size() != 0) tb_error("completion taken while cpl_axis_tready was held low");
  reg_expect_mask(REG_CH_STATUS, CMD_QUEUE_DEPTH << 4, 32'h1F1,
                  "CH_STATUS with the queue full of finished writes");

  // The next WRITE fills the command FIFO and stops there
  lba[STARTED] = random_lba();
  taken_before = int'(cmd_beats_taken);
  push_write(16'h0400 + 16'(STARTED), lba[STARTED], 3'h0);
  wait_host(3000);
  if (int'(cmd_beats_taken) - taken_before != CMD_FIFO_BEATS)
    tb_error($sformatf(
             "%0d beats of a WRITE taken with the queue full, expected %0d",
             int'(cmd_beats_taken) - taken_before,
             CMD_FIFO_BEATS
             ));

  // Gates now find nothing waiting to start
  repeat (2) begin
    write_gate_for(400);
    wait_ch(100);
  end
  reg_expect(REG_CNT_GATE_IGNORED, 2, "CNT_GATE_IGNORED with a full queue");
  reg_expect(REG_ERR_STATUS, (32'h1 << ERR_GATE_EMPTY) | (32'h1 << ERR_HALTED),
             "ERR_STATUS after gates with only finished commands queued");

  // Release: every write once and in order, then the waiting one flushed
  cpl_hold(1'b0);
  for (int i = 0; i < STARTED; i++)
    expect_status(16'h0400 + 16'(i), OP_WRITE, ST_OK, lba[i], $sformatf("write %0d", i));
  expect_status(16'h0400 + 16'(STARTED), OP_WRITE, ST_FLUSHED, lba[STARTED],
                "write accepted after the halt");
  cmd_idle();
  reg_expect(REG_CNT_FLUSHED, 1, "CNT_FLUSHED");
  recover();
  wait_ch(30);
  write_sector_ok(16'h0480, random_lba(), "write after the queue drained");
  reg_expect(REG_CNT_CPL, STARTED + 2, "CNT_CPL");
  reg_expect(REG_CNT_CMD, STARTED + 2, "CNT_CMD");
  expect_no_completion(500, "end of test");
endtask

// Completions of flushed READs pile up behind a held stream, so the port
// stops after the queue, the completion FIFO and the command FIFO are full
task automatic test_host_queue_depth();
  localparam int READS = 64;
  localparam int CAPACITY = CMD_QUEUE_DEPTH + CPL_FIFO_BEATS + CMD_FIFO_BEATS;
  logic [47:0] lba[int];
  int packets_before;
  int taken;

  cpl_hold(1'b1);
  packets_before = cmd_packets_taken;
  lba[0] = random_lba();
  cmd_push_desc(BAD_OPCODE_0, 1'b0, 3'h0, 16'h0450, lba[0]);
  for (int i = 1; i <= READS; i++) begin
    lba[i] = random_lba();
    push_read(16'h0450 + 16'(i), lba[i]);
  end
  wait_host(3000);
  taken = cmd_packets_taken - packets_before;
  if (taken != CAPACITY)
    tb_error($sformatf(
             "%0d command packets taken with every completion held, expected %0d", taken, CAPACITY
             ));
  reg_expect_mask(REG_CH_STATUS, (CMD_QUEUE_DEPTH << 4) | 1, 32'h1F1,
                  "CH_STATUS queue entries and halt with completions held");

  cpl_hold(1'b0);
  expect_status(16'h0450, 4'h0, ST_BAD_COMMAND, lba[0], "refused packet");
  for (int i = 1; i <= READS; i++)
    expect_status(16'h0450 + 16'(i), OP_READ, ST_FLUSHED, lba[i], $sformatf("READ %0d", i));
  cmd_idle();
  reg_expect(REG_CNT_FLUSHED, READS, "CNT_FLUSHED");
  reg_expect(REG_CNT_CPL, READS + 1, "CNT_CPL");
  recover();
  expect_no_completion(300, "end of test");
endtask

//----------------------------------------------------------------------------
// Host reset alone
//----------------------------------------------------------------------------

task automatic test_host_reset_host();
  logic [47:0] lba_old[3];
  logic [47:0] lba_new[2];
  logic [47:0] lba_bad;
  logic [31:0] data;
  logic err;

  // Channel state that must survive
  reg_write(REG_DRIVE_KEY_LO, 32'h1357_9BDF);
  reg_write(REG_DRIVE_KEY_HI, 32'h2468_ACE0);
  reg_write(PROFILE_BASE + 12'(3 * PROFILE_STRIDE) + 12'(PRF_LLR_SCALE), 32'h3C);
  reg_write(REG_IRQ_ENABLE, 32'h1F);
  repeat (3) sector_pulse();

  // One write under its gate, one write and one read queued
  foreach (lba_old[i]) lba_old[i] = random_lba();
  push_write(16'h0500, lba_old[0], 3'h0);
  push_write(16'h0501, lba_old[1], 3'h1);
  push_read(16'h0502, lba_old[2]);
  wait_write_ready();
  fork
    write_gate_for(SECTOR);
  join_none
  wait_ch(1500);
  reg_expect_mask(REG_CH_STATUS, 32'h1 << 13, 32'h1 << 13, "CH_STATUS.writing before the reset");

  // New traffic is queued while the host domain is in reset, and an APB
  // access is set up in the first cycle after it ends
  fork
    reset_host($urandom_range(16, 4));
  join_none
  wait (rst_host_n === 1'b0);
  foreach (lba_new[i]) lba_new[i] = random_lba();
  cmd_gap_pct = 0;
  push_write(16'h0500, lba_new[0], 3'h2);
  push_write(16'h0501, lba_new[1], 3'h3);
  apb_gap_max = 0;
  wait (rst_host_n === 1'b1);
  apb_read(REG_ID, data, err);
  if (err !== 1'b0 || data !== BLOCK_ID)
    tb_error($sformatf("ID read in the first cycle after a host reset: 0x%08h err %b", data, err));
  apb_gap_max = 3;
  cmd_gap_pct = 20;

  // Host registers are back at reset, the channel kept its own
  reg_expect(REG_IRQ_ENABLE, 0, "IRQ_ENABLE after a host reset");
  reg_expect(REG_DRIVE_KEY_LO, 32'h1357_9BDF, "DRIVE_KEY_LO after a host reset");
  reg_expect(REG_DRIVE_KEY_HI, 32'h2468_ACE0, "DRIVE_KEY_HI after a host reset");
  reg_expect(PROFILE_BASE + 12'(3 * PROFILE_STRIDE) + 12'(PRF_LLR_SCALE), 32'h3C,
             "PROFILE3 LLR_SCALE after a host reset");
  reg_expect(REG_CNT_SECTORS, 3, "CNT_SECTORS after a host reset");
  reg_expect_mask(REG_CH_STATUS, 32'h1 << 16, 32'h3 << 16, "CH_STATUS.epoch after a host reset");

  // The started write runs out, and its completion is dropped
  wait (write_gate === 1'b0);
  wait_ch(3000);
  reg_expect(REG_CNT_EPOCH_DROP, 1, "CNT_EPOCH_DROP");
  reg_expect(REG_CNT_FLUSHED, 0, "CNT_FLUSHED after a host reset");
  if (cpl_packets.size() != 0)
    tb_error($sformatf(
             "completion id 0x%04h seen after a host reset, expected none yet",
             cpl_packets[0].beats[0][15:0]
             ));

  // The same IDs again
  wait_write_ready();
  write_gate_for(SECTOR);
  expect_status(16'h0500, OP_WRITE, ST_OK, lba_new[0], "new write reusing ID 0x0500");
  write_gate_for(SECTOR);
  expect_status(16'h0501, OP_WRITE, ST_OK, lba_new[1], "new write reusing ID 0x0501");
  lba_bad = random_lba();
  cmd_push_desc(BAD_OPCODE_0, 1'b0, 3'h0, 16'h0502, lba_bad);
  expect_status(16'h0502, 4'h0, ST_BAD_COMMAND, lba_bad, "refused packet reusing ID 0x0502");
  recover();
  reg_expect(REG_CNT_CMD, 3, "CNT_CMD after a host reset");
  reg_expect(REG_CNT_CPL, 3, "CNT_CPL after a host reset");
  reg_expect(REG_CNT_EPOCH_DROP, 1, "CNT_EPOCH_DROP at the end");
  expect_no_completion(500, "end of test");
endtask

//----------------------------------------------------------------------------
// Channel reset alone
//----------------------------------------------------------------------------

// Beats of one packet taken after the last channel reset ended
function automatic int beats_after_reopen(input int packet);
  int count;
  count = 0;
  foreach (cmd_taken[i])
  if (cmd_taken[i].packet == packet && cmd_taken[i].ch_rises == ch_reset_rises) count++;
  return count;
endfunction

task automatic test_host_reset_channel();
  logic [47:0] lba;
  logic [31:0] data;
  logic [31:0] cnt_cmd;
  logic [127:0] offered;
  logic err;
  int packet;
  int refused;
  int dropped;

  // Channel state to be cleared, host state to be kept
  reg_write(REG_DRIVE_KEY_LO, 32'hCAFE_F00D);
  reg_write(REG_DRIVE_KEY_HI, 32'h0BAD_BEEF);
  reg_write(PROFILE_BASE + 12'(PRF_TARGET), 32'h0102_0304);
  reg_write(PROFILE_BASE + 12'(5 * PROFILE_STRIDE) + 12'(PRF_DECODE), 32'h221);
  reg_write(REG_IRQ_ENABLE, (32'h1 << IRQ_CH_DOWN) | (32'h1 << IRQ_IN_DROP));
  repeat (2) sector_pulse();
  lba = random_lba();
  cmd_push_desc(BAD_OPCODE_0, 1'b0, 3'h0, 16'h0600, lba);
  expect_status(16'h0600, 4'h0, ST_BAD_COMMAND, lba, "refused packet before the reset");
  lba = random_lba();
  push_read(16'h0601, lba);
  expect_status(16'h0601, OP_READ, ST_FLUSHED, lba, "READ while halted");
  write_gate_for(100);
  wait_ch(50);
  reg_expect(REG_CNT_GATE_IGNORED, 1, "CNT_GATE_IGNORED before the reset");
  reg_expect(REG_CNT_CMD, 2, "CNT_CMD before the reset");
  queue_restart();

  // Reset in the middle of a WRITE packet
  packet = cmd_packets_pushed;
  push_write(16'h0602, random_lba(), 3'h0);
  wait (cmd_beats_taken >= 2 + 80);
  fork
    reset_channel(30);
    begin
      wait (rst_ch_n === 1'b0);
      wait_host(6);
      apb_read(REG_DRIVE_KEY_LO, data, err);
      if (err !== 1'b1) tb_error("channel register read during a channel reset without PSLVERR");
      if (apb_wait_states > 1)
        tb_error($sformatf("refused channel access took %0d wait states", apb_wait_states));
      apb_write(PROFILE_BASE + 12'(PRF_TARGET), 32'h5555_5555, 4'hF, err);
      if (err !== 1'b1) tb_error("channel register write during a channel reset without PSLVERR");
      reg_expect_mask(REG_HOST_STATUS, 32'h1, 32'h1, "HOST_STATUS.channel_down during the reset");
    end
  join
  cmd_idle();
  wait_host(50);
  dropped = beats_after_reopen(packet);
  if (dropped == 0) tb_error("no beat of the cut packet came after the reset, test is void");
  reg_expect(REG_HOST_STATUS, 0, "HOST_STATUS after the cut packet");
  reg_expect(REG_CNT_IN_DROP, dropped, "CNT_IN_DROP after a cut WRITE");
  reg_expect_mask(REG_IRQ_STATUS, (32'h1 << IRQ_CH_DOWN) | (32'h1 << IRQ_IN_DROP),
                  (32'h1 << IRQ_CH_DOWN) | (32'h1 << IRQ_IN_DROP) | (32'h1 << IRQ_OUT_CUT),
                  "IRQ_STATUS after the cut packet");
  if (irq !== 1'b1) tb_error("irq low with CH_DOWN and IN_DROP pending and enabled");
  if (cpl_packets.size() != 0) tb_error("completion seen for a cut packet");

  // Channel registers are back at reset, host registers are not
  reg_expect(REG_DRIVE_KEY_LO, 0, "DRIVE_KEY_LO after a channel reset");
  reg_expect(REG_DRIVE_KEY_HI, 0, "DRIVE_KEY_HI after a channel reset");
  reg_expect(PROFILE_BASE + 12'(PRF_TARGET), profile_reset('h40),
             "PROFILE0 TARGET after a channel reset");
  reg_expect(PROFILE_BASE + 12'(5 * PROFILE_STRIDE) + 12'(PRF_DECODE), profile_reset('h68),
             "PROFILE5 DECODE after a channel reset");
  reg_expect(REG_CH_STATUS, 0, "CH_STATUS after a channel reset");
  reg_expect(REG_ERR_STATUS, 0, "ERR_STATUS after a channel reset");
  reg_expect(REG_CNT_GATE_IGNORED, 0, "CNT_GATE_IGNORED after a channel reset");
  reg_expect(REG_CNT_FLUSHED, 0, "CNT_FLUSHED after a channel reset");
  reg_expect(REG_CNT_SECTORS, 0, "CNT_SECTORS after a channel reset");
  reg_expect(REG_IRQ_ENABLE, (32'h1 << IRQ_CH_DOWN) | (32'h1 << IRQ_IN_DROP),
             "IRQ_ENABLE after a channel reset");
  reg_expect(REG_CNT_CPL, 2, "CNT_CPL after a channel reset");
  reg_read(REG_CNT_CMD, cnt_cmd);
  if (cnt_cmd < 2)
    tb_error($sformatf("CNT_CMD=%0d after a channel reset, expected 2 or more", cnt_cmd));
  reg_write_strb(REG_IRQ_STATUS, 32'h1F, 4'h1);

  // A command waiting at the port is taken when it reopens
  cmd_gap_pct = 0;
  fork
    reset_channel(16);
    begin
      wait (rst_ch_n === 1'b0);
      wait_host(6);
      lba = random_lba();
      push_write(16'h0610, lba, 3'h6);

      // Back-to-back channel reads from the release on; the first one that
      // is not refused must already see reset values
      wait (rst_ch_n === 1'b1);
      apb_gap_max = 0;
      refused = 0;
      do begin
        apb_read(PROFILE_BASE + 12'(PRF_TARGET), data, err);
        if (err === 1'b1) refused++;
      end while (err === 1'b1 && refused < 100);
      apb_gap_max = 3;
      if (err !== 1'b0 || data !== profile_reset('h40))
        tb_error($sformatf(
                 "first channel read after a reset: 0x%08h err %b, expected 0x%08h",
                 data,
                 err,
                 profile_reset(
                     'h40
                 )
                 ));
    end
  join
  wait_write_ready();
  cmd_gap_pct = 20;
  foreach (cmd_taken[i])
    if (cmd_taken[i].packet == cmd_packets_pushed - 1 && cmd_taken[i].ch_rises != ch_reset_rises)
      tb_error("a beat was taken while the ports were closed");
  write_gate_for(SECTOR);
  expect_status(16'h0610, OP_WRITE, ST_OK, lba, "write waiting at the port through a reset");
  reg_expect(REG_CNT_IN_DROP, dropped, "CNT_IN_DROP after a reset between packets");

  // A completion beat offered through a channel reset is held until taken
  cpl_hold(1'b1);
  lba = random_lba();
  cmd_push_desc(BAD_OPCODE_0, 1'b0, 3'h0, 16'h0620, lba);
  wait (cpl_axis_tvalid === 1'b1);
  wait_host(3);
  offered = cpl_axis_tdata;
  reset_channel(20);
  wait_host(60);
  if (cpl_axis_tvalid !== 1'b1 || cpl_axis_tdata !== offered)
    tb_error("completion beat withdrawn or changed across a channel reset");
  cpl_hold(1'b0);
  expect_status(16'h0620, 4'h0, ST_BAD_COMMAND, lba, "completion held through a reset");
  expect_no_completion(300, "after the held completion");
  reg_expect(REG_CNT_OUT_CUT, 0, "CNT_OUT_CUT after a held status beat");
  reg_expect_mask(REG_IRQ_STATUS, 0, 32'h1 << IRQ_OUT_CUT, "IRQ_STATUS.OUT_CUT");

  // The reset ended the halt of the refused packet
  lba = random_lba();
  cmd_push_desc(BAD_OPCODE_0, 1'b0, 3'h0, 16'h0621, lba);
  expect_status(16'h0621, 4'h0, ST_BAD_COMMAND, lba, "refused packet after the reset");
  recover();

  // A reset during a write gate stops the NRZ and loses the write
  lba = random_lba();
  push_write(16'h0630, lba, 3'h1);
  wait_write_ready();
  fork
    write_gate_for(1500);
    begin
      wait_ch(1000);
      reset_channel(300);
    end
  join
  wait_ch(100);
  expect_nrz_quiet(SECTOR, "after a reset during a write");
  expect_no_completion(100, "write cut by a channel reset");
  write_sector_ok(16'h0631, random_lba(), "write after a reset during a write");
  reg_expect(REG_CNT_IN_DROP, dropped, "CNT_IN_DROP at the end");
endtask

//----------------------------------------------------------------------------
// Channel resets at random phases while packets stream
//----------------------------------------------------------------------------

typedef struct {
  logic [15:0] id;
  logic [47:0] lba;
  bit is_write;
} storm_pkt_t;

storm_pkt_t storm_pkts[int];
bit storm_stop;

task automatic storm_feeder(input int write_pct);
  logic [15:0] id;
  id = 16'h7000;
  while (!storm_stop) begin
    if (cmd_queue.size() < 300) begin
      storm_pkt_t pkt;
      int packet;
      packet = cmd_packets_pushed;
      pkt.id = id;
      pkt.lba = random_lba();
      pkt.is_write = ($urandom_range(99, 0) < write_pct);
      if (pkt.is_write) push_write(id, pkt.lba, 3'($urandom()));
      else void'(push_bad($urandom_range(BAD_KINDS - 1, 0), id, pkt.lba));
      storm_pkts[packet] = pkt;
      id++;
    end else begin
      wait_host(20);
    end
  end
endtask

// Every packet taken whole after the last reset must complete, a packet cut
// by a reset must not, and the beats of cut packets taken after the ports
// reopened are exactly CNT_IN_DROP.
task automatic storm_check(input int drop_before, output int cut_count);
  longint unsigned last_cycle[int];
  int first_rises[int];
  int last_rises[int];
  int last_falls[int];
  int post_beats[int];
  bit cut[int];
  bit may_lose[int];
  int expected_drop;
  int completed;
  int lost;
  int packet;
  int next;
  logic [31:0] data;

  foreach (cmd_taken[i]) begin
    packet = cmd_taken[i].packet;
    if (!first_rises.exists(packet)) first_rises[packet] = cmd_taken[i].ch_rises;
    if (cmd_taken[i].last) begin
      last_cycle[packet] = cmd_taken[i].at_ch_cycle;
      last_rises[packet] = cmd_taken[i].ch_rises;
      last_falls[packet] = cmd_taken[i].ch_falls;
    end
  end
  expected_drop = 0;
  cut_count = 0;
  foreach (last_rises[p]) begin
    cut[p] = first_rises[p] != last_rises[p];
    may_lose[p] = ch_reset_falls > last_rises[p];
    post_beats[p] = 0;
  end
  foreach (cmd_taken[i]) begin
    packet = cmd_taken[i].packet;
    if (cut[packet] && cmd_taken[i].ch_rises == last_rises[packet]) post_beats[packet]++;
  end
  foreach (cut[p]) begin
    if (cut[p]) begin
      expected_drop += post_beats[p];
      cut_count++;
    end
  end

  // Completions against the packets, in order
  next = 0;
  void'(last_rises.first(next));
  completed = 0;
  lost = 0;
  while (cpl_packets.size() != 0) begin
    cpl_pkt_t cpl;
    logic [127:0] beat;
    logic [3:0] status;
    cpl = cpl_packets.pop_front();
    if (cpl.beats.size() != 1 || cpl.tuser_last)
      tb_error($sformatf(
               "completion of %0d beats, tuser %b, expected a status beat alone",
               cpl.beats.size(),
               cpl.tuser_last
               ));
    if (cpl.beats.size() == 0) continue;
    beat   = cpl.beats[0];
    status = beat[23:20];
    while (last_rises.exists(
        next
    ) && (cut[next] || storm_pkts[next].id !== beat[15:0])) begin
      if (!cut[next] && !may_lose[next])
        tb_error($sformatf(
                 "%s packet %0d id 0x%04h taken at cycle %0d, never completed",
                 storm_pkts[next].is_write ? "WRITE" : "refused",
                 next,
                 storm_pkts[next].id,
                 last_cycle[next]
                 ));
      if (!cut[next]) lost++;
      next++;
    end
    if (!last_rises.exists(next)) begin
      tb_error($sformatf("completion id 0x%04h out of order, duplicated or unknown", beat[15:0]));
      continue;
    end
    if (beat[63:24] !== '0 || beat[127:112] !== '0)
      tb_error(
          $sformatf(
          "completion id 0x%04h has reserved or read-only fields set: 0x%032h", beat[15:0], beat));
    if (storm_pkts[next].is_write && beat[19:16] !== OP_WRITE)
      tb_error($sformatf("completion id 0x%04h of a WRITE has opcode %0d", beat[15:0], beat[19:16]
               ));
    if (beat[111:64] !== storm_pkts[next].lba)
      tb_error($sformatf(
               "completion id 0x%04h has lba 0x%012h, expected 0x%012h",
               beat[15:0],
               beat[111:64],
               storm_pkts[next].lba
               ));
    if (storm_pkts[next].is_write ?
        !(status inside {ST_OK, ST_WRITE_UNDERRUN, ST_FLUSHED}) :
        status != ST_BAD_COMMAND)
      tb_error($sformatf(
               "completion id 0x%04h (%s) has status %s",
               beat[15:0],
               storm_pkts[next].is_write ? "WRITE" : "refused packet",
               status_name(
                   status
               )
               ));
    completed++;
    next++;
  end
  while (last_rises.exists(
      next
  )) begin
    if (!cut[next] && !may_lose[next])
      tb_error($sformatf(
               "%s packet %0d id 0x%04h taken at cycle %0d, never completed",
               storm_pkts[next].is_write ? "WRITE" : "refused",
               next,
               storm_pkts[next].id,
               last_cycle[next]
               ));
    next++;
  end

  if (tb_errors != 0) begin
    logic [31:0] value;
    reg_read(REG_HOST_STATUS, value);
    $display("storm: HOST_STATUS 0x%08h", value);
    reg_read(REG_CH_STATUS, value);
    $display("storm: CH_STATUS 0x%08h", value);
    reg_read(REG_ERR_STATUS, value);
    $display("storm: ERR_STATUS 0x%08h", value);
    reg_read(REG_CNT_GATE_IGNORED, value);
    $display("storm: CNT_GATE_IGNORED %0d", value);
    reg_read(REG_CNT_FLUSHED, value);
    $display("storm: CNT_FLUSHED %0d", value);
    $display("storm: %0d write gates in the run", wgate_count);
  end

  reg_read(REG_CNT_IN_DROP, data);
  if (data != drop_before + expected_drop)
    tb_error($sformatf(
             "CNT_IN_DROP=%0d, expected %0d from %0d cut packets",
             data,
             drop_before + expected_drop,
             cut_count
             ));
  if (expected_drop != 0)
    reg_expect_mask(REG_IRQ_STATUS, 32'h1 << IRQ_IN_DROP, 32'h1 << IRQ_IN_DROP,
                    "IRQ_STATUS.IN_DROP after cut packets");
  if (ch_reset_rise_cycle.size() != 0)
    $display(
        "storm: last channel reset from cycle %0d to %0d, test ended at %0d",
        ch_reset_fall_cycle[$],
        ch_reset_rise_cycle[$],
        ch_cycle
    );
  $display("storm: %0d packets, %0d completed, %0d lost to a reset, %0d cut, %0d beats dropped",
           last_rises.size(), completed, lost, cut_count, expected_drop);
endtask

// Drive gates until the queue has drained and nothing more comes back. A
// refused packet behind an unstarted WRITE halts the queue with that WRITE
// still at its head, so the queue is restarted as software would.
task automatic storm_drain();
  logic [31:0] status;
  int quiet;
  int seen;
  quiet = 0;
  seen  = cpl_packets_taken;
  for (int round = 0; round < 80 && quiet < 3; round++) begin
    reg_read(REG_CH_STATUS, status);
    if ((status & 32'h1) != 0) begin
      clear_errors();
      reg_write(REG_CH_CTRL, 32'h1);
      wait_ch(30);
    end
    write_gate_for(SECTOR);
    wait_ch(2000);
    if (cmd_queue.size() == 0 && cmd_axis_tvalid !== 1'b1 && cpl_packets_taken == seen) quiet++;
    else quiet = 0;
    seen = cpl_packets_taken;
  end
  if (cmd_queue.size() != 0) tb_error("command stream did not drain after the resets");
endtask

task automatic reset_storm(input int resets, input int write_pct, input bit with_gates);
  storm_stop = 1'b0;
  fork
    storm_feeder(write_pct);
  join_none
  for (int i = 0; i < resets; i++) begin
    wait_ch($urandom_range(4000, 1500));
    if (with_gates && $urandom_range(1, 0) == 1) begin
      write_gate_for(SECTOR);
      wait_ch($urandom_range(300, 0));
    end
    reset_channel($urandom_range(40, 6));
  end
  wait_ch(1500);
  storm_stop = 1'b1;
  storm_drain();
endtask

task automatic test_host_reset_phase();
  int cuts;
  reset_storm(12, 40, 1'b1);
  storm_check(0, cuts);
  reg_expect(REG_CNT_OUT_CUT, 0, "CNT_OUT_CUT with status-only completions");
  if (cuts == 0) $display("note: no packet was cut in this seed");
endtask

// No read data exists yet, so every completion is a single status beat and
// a channel reset must never add a closing beat.
task automatic test_host_cut_output();
  int cuts;
  cpl_ready_pct = 30;
  reset_storm(10, 0, 1'b0);
  cpl_ready_pct = 80;
  storm_check(0, cuts);
  reg_expect(REG_CNT_OUT_CUT, 0, "CNT_OUT_CUT with status-only completions");
  reg_expect_mask(REG_IRQ_STATUS, 0, 32'h1 << IRQ_OUT_CUT, "IRQ_STATUS.OUT_CUT");
  $display("cut output: %0d input packets cut by the resets", cuts);
endtask

//----------------------------------------------------------------------------
// Random traffic against a scoreboard
//----------------------------------------------------------------------------

localparam int PENDING = -1;

logic [15:0] sb_id[int];
logic [3:0] sb_opcode[int];
logic [47:0] sb_lba[int];
int sb_status[int];
longint unsigned sb_earliest[int];
int sb_tally[int];
int sb_count;
int sb_head;
bit sb_done;

typedef struct {
  int seq;
  bit is_write;
} sb_unstarted_t;

function automatic int sb_add(input logic [15:0] id, input logic [3:0] opcode,
                              input logic [47:0] lba, input int status);
  sb_id[sb_count] = id;
  sb_opcode[sb_count] = opcode;
  sb_lba[sb_count] = lba;
  sb_status[sb_count] = status;
  sb_earliest[sb_count] = 0;
  sb_count++;
  return sb_count - 1;
endfunction

task automatic sb_checker();
  cpl_pkt_t p;
  while (!sb_done || cpl_packets.size() != 0) begin
    if (cpl_packets.size() == 0) begin
      @(posedge clk_host);
      continue;
    end
    p = cpl_packets.pop_front();
    if (sb_head >= sb_count) begin
      tb_error($sformatf("completion id 0x%04h with no command outstanding", p.beats[0][15:0]));
      continue;
    end
    if (sb_status[sb_head] == PENDING) begin
      tb_error($sformatf("completion id 0x%04h before its gate was given", p.beats[0][15:0]));
      sb_status[sb_head] = int'(p.beats[0][23:20]);
    end
    sb_tally[sb_status[sb_head]]++;
    check_status_pkt(p, sb_id[sb_head], sb_opcode[sb_head], 4'(sb_status[sb_head]), sb_lba[sb_head],
                     $sformatf("command %0d", sb_head));
    if (p.at_ch_cycle < sb_earliest[sb_head])
      tb_error($sformatf(
               "command %0d completed at cycle %0d, before its sector ended at %0d",
               sb_head,
               p.at_ch_cycle,
               sb_earliest[sb_head]
               ));
    sb_head++;
  end
endtask

// Background register traffic on words nothing else touches
bit register_traffic_stop;

task automatic register_traffic();
  logic [11:0] addrs [$];
  logic [31:0] shadow[logic [11:0]];
  logic [31:0] mask  [logic [11:0]];
  logic [11:0] addr;
  logic [31:0] data;
  logic [ 3:0] strb;
  for (int zone = 0; zone < ZONES; zone++) begin
    for (int offset = 0; offset <= 'h68; offset += 4) begin
      if ($urandom_range(3, 0) != 0) continue;
      addr = PROFILE_BASE + 12'(zone * PROFILE_STRIDE + offset);
      addrs.push_back(addr);
      shadow[addr] = profile_reset(offset);
      mask[addr]   = profile_mask(offset);
    end
  end
  addrs.push_back(REG_DRIVE_KEY_LO);
  addrs.push_back(REG_DRIVE_KEY_HI);
  shadow[REG_DRIVE_KEY_LO] = 0;
  shadow[REG_DRIVE_KEY_HI] = 0;
  mask[REG_DRIVE_KEY_LO]   = 32'hFFFF_FFFF;
  mask[REG_DRIVE_KEY_HI]   = 32'hFFFF_FFFF;
  while (!register_traffic_stop) begin
    wait_host($urandom_range(200, 20));
    addr = addrs[$urandom_range(addrs.size()-1, 0)];
    case ($urandom_range(
        2, 0
    ))
      0: reg_expect(addr, shadow[addr], "register under traffic");
      1: begin
        data = $urandom();
        strb = 4'($urandom());
        reg_write_strb(addr, data, strb);
        shadow[addr] = (shadow[addr] & ~strb_mask(strb)) | (data & strb_mask(strb) & mask[addr]);
      end
      default: reg_expect(REG_ID, BLOCK_ID, "ID under traffic");
    endcase
  end
endtask

task automatic test_host_random();
  sb_unstarted_t unstarted[$];
  bit halted;
  bit final_quiet;
  int flushed;
  int ignored;
  int unstarted_writes;
  int packets;
  logic [31:0] errors;
  logic [15:0] next_id;
  logic [47:0] lba;
  int seq;
  int steps;

  if (!$value$plusargs("steps=%d", steps)) steps = 400;
  halted = 1'b0;
  flushed = 0;
  ignored = 0;
  packets = 0;
  errors = 0;
  next_id = 16'($urandom());
  sb_count = 0;
  sb_head = 0;
  sb_done = 1'b0;
  register_traffic_stop = 1'b0;
  fork
    sb_checker();
    register_traffic();
  join_none

  final_quiet = 1'b0;
  for (int step = 0; step < steps || !final_quiet; step++) begin
    int action;
    action = (step >= steps) ? 99 : $urandom_range(99, 0);

    // Most halts end at the next quiet point
    if (halted && unstarted.size() == 0 && $urandom_range(99, 0) < 60) action = 99;
    unstarted_writes = 0;
    foreach (unstarted[i]) if (unstarted[i].is_write) unstarted_writes++;

    // Two codeword buffers, so at most two writes wait for a gate
    if (action < 35 && unstarted_writes >= 2) action = 50;

    if (action < 35) begin
      lba = random_lba();
      push_write(next_id, lba, 3'($urandom()));
      seq = sb_add(next_id, OP_WRITE, lba, halted ? int'(ST_FLUSHED) : PENDING);
      if (halted) flushed++;
      else unstarted.push_back('{seq: seq, is_write: 1'b1});
      next_id++;
      packets++;
    end else if (action < 40) begin
      lba = random_lba();
      push_read(next_id, lba);
      seq = sb_add(next_id, OP_READ, lba, halted ? int'(ST_FLUSHED) : PENDING);
      if (halted) flushed++;
      else unstarted.push_back('{seq: seq, is_write: 1'b0});
      next_id++;
      packets++;
    end else if (action < 48 && unstarted.size() == 0) begin
      // Refused even while halted. Behind a queued WRITE it would hold that
      // WRITE until the next restart, which the model leaves out.
      logic [3:0] opcode;
      lba = random_lba();
      opcode = push_bad($urandom_range(BAD_KINDS - 1, 0), next_id, lba);
      void'(sb_add(next_id, opcode, lba, int'(ST_BAD_COMMAND)));
      halted = 1'b1;
      errors |= ERR_BAD_HALT;
      next_id++;
      packets++;
    end else if (action < 52 && !halted && unstarted.size() == 0) begin
      // Gate while the data of the new head is still held back
      lba = random_lba();
      cmd_push_desc(OP_WRITE, 1'b0, 3'($urandom()), next_id, lba);
      push_write_beats(16, 1'b0);
      void'(sb_add(next_id, OP_WRITE, lba, int'(ST_WRITE_UNDERRUN)));
      errors |= 32'h1 << ERR_WRITE_UNDERRUN;
      next_id++;
      packets++;
      cmd_idle();
      wait_ch(200);
      fork
        write_gate_for(SECTOR + $urandom_range(200, 0));
        begin
          wait_ch($urandom_range(100, 20));
          push_write_beats(USER_BEATS - 16, 1'b1);
        end
      join
    end else if (action < 85 || unstarted.size() != 0) begin
      // A gate once the stream is quiet, with a ready codeword at the head
      bit read;
      int cycles;
      bit halt_now;
      int cause;
      cmd_idle();
      wait_ch((unstarted.size() != 0 && unstarted[0].is_write) ? READY_MARGIN : 150);
      read = (unstarted.size() == 0 || unstarted[0].is_write) && ($urandom_range(9, 0) == 0);
      cycles = ($urandom_range(4, 0) == 0) ? $urandom_range(SECTOR - 1, 50) :
          SECTOR + $urandom_range(300, 0);
      halt_now = 1'b0;
      cause = 0;
      if (halted) begin
        ignored++;
      end else if (unstarted.size() == 0) begin
        halt_now = 1'b1;
        cause = ERR_GATE_EMPTY;
      end else if (read || !unstarted[0].is_write) begin
        halt_now = 1'b1;
        cause = ERR_GATE_TYPE;
      end else begin
        seq = unstarted.pop_front().seq;
        sb_status[seq] = (cycles >= SECTOR) ? int'(ST_OK) : int'(ST_WRITE_SHORT);
        sb_earliest[seq] = ch_cycle + ((cycles >= SECTOR) ? longint'(SECTOR) : longint'(cycles));
        if (cycles < SECTOR) errors |= 32'h1 << ERR_WRITE_SHORT;
      end
      if (halt_now) begin
        ignored++;
        halted = 1'b1;
        errors |= (32'h1 << cause) | (32'h1 << ERR_HALTED);
        foreach (unstarted[i]) sb_status[unstarted[i].seq] = int'(ST_FLUSHED);
        flushed += unstarted.size();
        unstarted.delete();
      end
      if (read) read_gate_for(cycles);
      else write_gate_for(cycles);
      wait_ch($urandom_range(200, 0));
    end else begin
      // Quiet point: every outcome known, counters and error bits checked
      cmd_idle();
      wait (sb_head == sb_count || ch_cycle > max_cycles);
      wait_ch(100);
      reg_expect(REG_CNT_FLUSHED, flushed, "CNT_FLUSHED at a quiet point");
      reg_expect(REG_CNT_GATE_IGNORED, ignored, "CNT_GATE_IGNORED at a quiet point");
      reg_expect(REG_ERR_STATUS, errors, "ERR_STATUS at a quiet point");
      reg_expect_mask(REG_CH_STATUS, 32'(halted), 32'h1, "CH_STATUS.halted at a quiet point");
      clear_errors();
      errors = 0;
      if (halted) queue_restart();
      halted = 1'b0;
      final_quiet = step >= steps;
    end
  end

  sb_done = 1'b1;
  register_traffic_stop = 1'b1;
  wait (cpl_packets.size() == 0);
  wait_host(300);
  if (sb_head != sb_count) tb_error($sformatf("%0d of %0d commands completed", sb_head, sb_count));
  reg_expect(REG_CNT_CMD, packets, "CNT_CMD at the end");
  reg_expect(REG_CNT_CPL, packets, "CNT_CPL at the end");
  $display("random: %0d commands, %0d gates ignored", sb_count, ignored);
  foreach (sb_tally[status])
    $display("random: %0d completed %s", sb_tally[status], status_name(4'(status)));
endtask

//----------------------------------------------------------------------------
// Channel resets shorter than a clk_ch cycle, and with clk_host stopped
//----------------------------------------------------------------------------

localparam int READ_RECORD = 4724;
localparam int RECORD_TAIL = 16;
localparam int OPEN_TRIES = 400;
localparam int STOPPED_EDGES = 3000;
localparam int STOPPED_IDLE_EDGES = 2000;
localparam logic [31:0] DRIVE_KEY_SET_LO = 32'h3C5A_9617;
localparam logic [31:0] DRIVE_KEY_SET_HI = 32'h0F1E_2D4B;
localparam logic [31:0] TARGET_SET = 32'h0908_0706;
localparam logic [31:0] ZONE_FREQ_SET = 32'h8000_1234;
localparam logic [31:0] ERR_GATE_HALT = (32'h1 << ERR_GATE_EMPTY) | (32'h1 << ERR_HALTED);

logic [47:0] write_queued_lba;
logic [127:0] write_queued_user[USER_BEATS];

// The write port must read zero on every clk_ch cycle from a fall of
// rst_ch_n until the test lets the next write through
bit port_watch;
string port_watch_label;
int port_watch_edges;
int port_watch_bad;
int port_watch_first_bad;

// verilator lint_off BLKSEQ
always @(negedge clk_ch) begin
  if (port_watch) begin
    if (write_nrz !== '0 || write_precomp !== '0) begin
      if (port_watch_bad == 0) port_watch_first_bad = port_watch_edges;
      if (port_watch_bad < 8)
        tb_error($sformatf(
                 "write port nrz=%h precomp=%h in cycle %0d after the channel reset, expected zero",
                 write_nrz,
                 write_precomp,
                 port_watch_edges
                 ));
      port_watch_bad++;
    end
    port_watch_edges++;
  end
end
// verilator lint_on BLKSEQ

function automatic void port_watch_start();
  port_watch = 1'b1;
  port_watch_edges = 0;
  port_watch_bad = 0;
  port_watch_first_bad = 0;
endfunction

task automatic port_watch_stop();
  string what;
  if (!port_watch) return;
  what = port_watch_label;
  port_watch = 1'b0;
  if (port_watch_bad != 0)
    tb_error($sformatf(
             "%s: write port not zero on %0d of %0d cycles between the channel reset and the next write, first in cycle %0d",
             what,
             port_watch_bad,
             port_watch_edges,
             port_watch_first_bad
             ));
  else $display("kr_tb: %s: write port zero for %0d cycles", what, port_watch_edges);
endtask

// verilator lint_off ZERODLY

// Low pulse of rst_ch_n of width ps, starting offset ps after a clk_ch edge
task automatic reset_channel_ps(input int offset, input int width);
  longint unsigned edge_number;
  @(posedge clk_ch);
  edge_number = ch_cycle;
  #(offset);
  rst_ch_n = 1'b0;
  port_watch_start();
  ch_reset_falls++;
  ch_reset_fall_cycle.push_back(ch_cycle);
  #(width);
  rst_ch_n = 1'b1;
  ch_reset_rises++;
  ch_reset_rise_cycle.push_back(ch_cycle);
  $display("kr_tb: rst_ch_n low for %0d ps from %0d ps after clk_ch edge %0d", width, offset,
           edge_number);
endtask

// verilator lint_on ZERODLY

// Low for a whole number of clk_ch cycles, at a random phase
task automatic reset_channel_cycles(input int cycles);
  reset_channel_ps($urandom_range(CH_PERIOD - 2, 1), cycles * CH_PERIOD);
endtask

task automatic host_clock_halt();
  @(negedge clk_host);
  host_clock_stop = 1'b1;
  $display("kr_tb: clk_host stopped at clk_ch cycle %0d", ch_cycle);
endtask

function automatic void host_clock_resume();
  host_clock_stop = 1'b0;
  $display("kr_tb: clk_host resumes at clk_ch cycle %0d", ch_cycle);
endfunction

// Channel state that a reset must clear
task automatic set_channel_state();
  reg_write(REG_DRIVE_KEY_LO, DRIVE_KEY_SET_LO);
  reg_write(REG_DRIVE_KEY_HI, DRIVE_KEY_SET_HI);
  reg_write(PROFILE_BASE + 12'(PRF_TARGET), TARGET_SET);
  reg_write(REG_ZONE_FREQ, ZONE_FREQ_SET);
  repeat (2) sector_pulse();
  reg_expect(REG_CNT_SECTORS, 2, "CNT_SECTORS before the reset");
  reg_write_strb(REG_IRQ_STATUS, 32'h1F, 4'h1);
endtask

// Channel reads back to back from now on. Each completes with the value
// before the reset, is refused while the ports are closed, or shows the reset
// value, in that order, and the reads end at the first reset value.
task automatic read_through_reset(input string what);
  logic [31:0] data;
  logic err;
  int phase;
  int reads;
  int refused;
  apb_gap_max = 0;
  phase = 0;
  reads = 0;
  refused = 0;
  while (phase < 2 && reads < OPEN_TRIES) begin
    apb_read(REG_DRIVE_KEY_LO, data, err);
    reads++;
    if (err === 1'b1) begin
      phase = 1;
      refused++;
    end else if (err === 1'b0 && data === 32'h0) begin
      phase = 2;
    end else if (err !== 1'b0 || data !== DRIVE_KEY_SET_LO || phase == 1) begin
      tb_error($sformatf(
               "%s: DRIVE_KEY_LO read 0x%08h PSLVERR=%b after %0d refused reads",
               what,
               data,
               err,
               refused
               ));
    end
  end
  apb_gap_max = 3;
  if (phase != 2)
    tb_error($sformatf("%s: DRIVE_KEY_LO not back at reset after %0d reads", what, reads));
  $display("kr_tb: %s: %0d reads, %0d refused, reset value at the last", what, reads, refused);
endtask

// Channel registers at reset, host registers kept, the interrupted WRITE lost
task automatic expect_after_reset(input bit gate_high, input int queued, input logic [31:0] cnt_cpl,
                                  input bit check_ch_error, input string what);
  reg_expect(REG_HOST_STATUS, 0, {what, ": HOST_STATUS"});
  reg_expect_mask(REG_IRQ_STATUS, 32'h1 << IRQ_CH_DOWN, 32'h1F & ~(32'h1 << IRQ_CH_ERROR), {
                  what, ": IRQ_STATUS"});
  if (check_ch_error || !gate_high)
    reg_expect_mask(REG_IRQ_STATUS, gate_high ? (32'h1 << IRQ_CH_ERROR) : 32'h0,
                    32'h1 << IRQ_CH_ERROR, {what, ": IRQ_STATUS.CH_ERROR for the gate error"});
  reg_expect(REG_CNT_OUT_CUT, 0, {what, ": CNT_OUT_CUT"});
  reg_expect(REG_CNT_IN_DROP, 0, {what, ": CNT_IN_DROP"});
  reg_expect(REG_CNT_CPL, cnt_cpl, {what, ": CNT_CPL"});
  reg_expect(REG_DRIVE_KEY_LO, 0, {what, ": DRIVE_KEY_LO"});
  reg_expect(REG_DRIVE_KEY_HI, 0, {what, ": DRIVE_KEY_HI"});
  reg_expect(PROFILE_BASE + 12'(PRF_TARGET), profile_reset('h40), {what, ": PROFILE0 TARGET"});
  reg_expect(REG_ZONE_FREQ, 0, {what, ": ZONE_FREQ0"});
  reg_expect(REG_CNT_SECTORS, 0, {what, ": CNT_SECTORS"});
  reg_expect(REG_CNT_FLUSHED, 0, {what, ": CNT_FLUSHED"});
  reg_expect(REG_CNT_EPOCH_DROP, 0, {what, ": CNT_EPOCH_DROP"});

  // A write gate still high when the channel leaves reset rises on an empty queue
  reg_expect(REG_ERR_STATUS, gate_high ? ERR_GATE_HALT : 32'h0, {what, ": ERR_STATUS"});
  reg_expect(REG_CNT_GATE_IGNORED, gate_high ? 1 : 0, {what, ": CNT_GATE_IGNORED"});
  reg_expect(REG_CH_STATUS, (gate_high ? 32'h1 : 32'h0) | 32'(queued << 4), {what, ": CH_STATUS"});
  expect_no_completion(300, {what, ": interrupted WRITE"});
  if (gate_high) recover();
  reg_write_strb(REG_IRQ_STATUS, 32'h1F, 4'h1);
endtask

// A WRITE, its NRZ taken into the plant, and a READ of it that must return
// the same user data
task automatic write_then_read(input logic [15:0] id, input bit queued, input string what);
  logic [127:0] user[USER_BEATS];
  logic [47:0] lba;
  cpl_pkt_t p;
  int wrong;
  lba = random_lba();
  if (!queued) begin
    cmd_push_desc(OP_WRITE, 1'b0, 3'h0, id, lba);
    foreach (user[i]) begin
      user[i] = random_beat();
      cmd_push(user[i], i == USER_BEATS - 1);
    end
  end else begin
    lba  = write_queued_lba;
    user = write_queued_user;
  end
  wait_write_ready();
  sector_pulse();
  port_watch_stop();
  plant.clear_write();
  fork
    write_gate_for(SECTOR);
    begin
      do @(negedge clk_ch); while (wcap_gate_q !== 1'b1);
      for (int line = 0; line < WRITE_LATENCY + SECTOR + RECORD_TAIL; line++) begin
        if (line >= WRITE_LATENCY) plant.push_cycle(write_nrz, write_precomp);
        @(negedge clk_ch);
      end
    end
  join
  expect_status(id, OP_WRITE, ST_OK, lba, {what, ": WRITE"});

  cmd_push_desc(OP_READ, 1'b0, 3'h0, id + 16'h1, lba);
  cmd_idle();
  wait_ch(100);
  sector_pulse();
  read_gate_for(READ_RECORD);
  cpl_get(p, CPL_TIMEOUT);
  if (p.beats.size() != 1 + USER_BEATS || p.tuser_last) begin
    tb_error($sformatf(
             "%s: READ completion of %0d beats, tuser %b, expected %0d beats",
             what,
             p.beats.size(),
             p.tuser_last,
             1 + USER_BEATS
             ));
    return;
  end
  if (p.beats[0][15:0] !== id + 16'h1 || p.beats[0][19:16] !== OP_READ ||
      p.beats[0][23:20] !== ST_OK || p.beats[0][111:64] !== lba)
    tb_error($sformatf(
             "%s: READ status beat %h, expected id 0x%04h OK lba 0x%012h",
             what,
             p.beats[0],
             id + 16'h1,
             lba
             ));
  wrong = 0;
  foreach (user[i]) if (p.beats[1+i] !== user[i]) wrong++;
  if (wrong != 0)
    tb_error($sformatf("%s: %0d of %0d read data beats differ", what, wrong, USER_BEATS));
  reg_expect(REG_ERR_STATUS, 0, {what, ": ERR_STATUS at the end"});
  reg_expect(REG_CNT_IN_DROP, 0, {what, ": CNT_IN_DROP at the end"});
  reg_expect(REG_CNT_OUT_CUT, 0, {what, ": CNT_OUT_CUT at the end"});
endtask

function automatic void push_write_kept(input logic [15:0] id);
  write_queued_lba = random_lba();
  cmd_push_desc(OP_WRITE, 1'b0, 3'h0, id, write_queued_lba);
  foreach (write_queued_user[i]) begin
    write_queued_user[i] = random_beat();
    cmd_push(write_queued_user[i], i == USER_BEATS - 1);
  end
endfunction

task automatic wait_ports_open(input string what);
  logic [31:0] status;
  logic err;
  int tries;
  tries = 0;
  do begin
    apb_read(REG_HOST_STATUS, status, err);
    tries++;
  end while (status[0] !== 1'b0 && tries < OPEN_TRIES);
  if (status[0] !== 1'b0 || err !== 1'b0)
    tb_error($sformatf("%s: HOST_STATUS 0x%08h PSLVERR=%b after %0d reads", what, status, err, tries
             ));
endtask

// Pulses shorter than a clk_ch cycle under a write gate held high, at three
// points of the sector and three phases of the clock
task automatic test_host_reset_short();
  int at[3] = '{200, 1500, 3800};
  int offset[3] = '{700, CH_PERIOD - 150, 800};
  int width[3] = '{50, 300, 550};
  logic [31:0] cnt_cpl;

  write_sector_ok(16'h0700, random_lba(), "write before the resets");
  for (int k = 0; k < 3; k++) begin
    string what;
    what = $sformatf("%0d ps pulse %0d cycles into a write", width[k], at[k]);
    set_channel_state();
    reg_read(REG_CNT_CPL, cnt_cpl);
    push_write(16'h0710 + 16'(k), random_lba(), 3'($urandom()));
    wait_write_ready();
    sector_pulse();
    port_watch_stop();
    fork
      write_gate_for(SECTOR);
      begin
        wait_ch(at[k]);
        port_watch_label = what;
        reset_channel_ps(offset[k], width[k]);
        read_through_reset(what);
      end
    join
    wait_ports_open(what);
    expect_after_reset(1'b1, 0, cnt_cpl, 1'b1, what);
  end
  write_then_read(16'h0720, 1'b0, "after the short pulses");
endtask

// clk_host held low while rst_ch_n falls and rises under a write gate; the
// reset is taken once clk_host runs again
task automatic test_host_stop_write();
  int cycles[2] = '{1, 50};
  logic [31:0] cnt_cpl;

  for (int k = 0; k < 2; k++) begin
    string what;
    what = $sformatf("%0d-cycle reset with clk_host stopped in a write", cycles[k]);
    set_channel_state();
    reg_read(REG_CNT_CPL, cnt_cpl);
    push_write(16'h0730 + 16'(k), random_lba(), 3'($urandom()));
    wait_write_ready();
    sector_pulse();
    port_watch_stop();
    fork
      write_gate_for(SECTOR);
      begin
        wait_ch(300 + 150 * k);
        host_clock_halt();
        wait_ch(20);
        port_watch_label = what;
        reset_channel_cycles(cycles[k]);
        wait_ch(STOPPED_EDGES);
        host_clock_resume();
        read_through_reset(what);
      end
    join
    wait_ports_open(what);
    expect_after_reset(1'b1, 0, cnt_cpl, 1'b1, what);
  end
  write_then_read(16'h0740, 1'b0, "after the resets with clk_host stopped");
endtask

// No traffic: clk_host stopped through a 50-cycle reset, then a WRITE waits
// at the port and channel reads run back to back as clk_host resumes
task automatic test_host_stop_idle();
  logic [31:0] cnt_cpl;
  logic [31:0] cnt_cmd;
  logic [31:0] irq_status;
  logic err;
  int tries;
  string what;
  what = "50-cycle reset with clk_host stopped";

  reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_CH_DOWN);
  set_channel_state();
  reg_read(REG_CNT_CPL, cnt_cpl);
  reg_read(REG_CNT_CMD, cnt_cmd);
  host_clock_halt();
  wait_ch(20);
  port_watch_label = what;
  reset_channel_cycles(50);
  wait_ch(STOPPED_IDLE_EDGES);
  host_clock_resume();

  // CH_DOWN is raised as the host side sees the reset and closes its ports
  apb_gap_max = 0;
  tries = 0;
  do begin
    apb_read(REG_IRQ_STATUS, irq_status, err);
    tries++;
  end while (irq_status[IRQ_CH_DOWN] !== 1'b1 && tries < 40);
  apb_gap_max = 3;
  if (irq_status[IRQ_CH_DOWN] !== 1'b1)
    tb_error($sformatf("%s: no CH_DOWN in %0d reads after clk_host resumed", what, tries));
  cmd_gap_pct = 0;
  push_write_kept(16'h0750);
  read_through_reset(what);
  cmd_gap_pct = 20;
  if (irq !== 1'b1) tb_error("irq low with CH_DOWN pending and enabled");
  cmd_idle();
  wait_host(20);
  reg_expect(REG_CNT_CMD, cnt_cmd + 1, {what, ": CNT_CMD with the WRITE taken"});
  expect_after_reset(1'b0, 1, cnt_cpl, 1'b1, what);
  write_then_read(16'h0750, 1'b1, what);
  reg_expect(REG_CNT_CMD, cnt_cmd + 2, {what, ": CNT_CMD at the end"});
endtask

// The gate of host_reset_short held high through resets of 4 and 24 clk_host
// cycles
task automatic test_host_reset_gate();
  logic [31:0] cnt_cpl;
  for (int k = 0; k < 2; k++) begin
    string what;
    what = $sformatf("%0d-cycle reset under a write gate", 4 + 20 * k);
    set_channel_state();
    reg_read(REG_CNT_CPL, cnt_cpl);
    push_write(16'h0760 + 16'(k), random_lba(), 3'($urandom()));
    wait_write_ready();
    sector_pulse();
    port_watch_stop();
    fork
      write_gate_for(SECTOR);
      begin
        wait_ch(300);
        port_watch_label = what;
        fork
          reset_channel(4 + 20 * k);
          begin
            wait (rst_ch_n === 1'b0);
            port_watch_start();
          end
        join
        read_through_reset(what);
      end
    join
    wait_ports_open(what);
    expect_after_reset(1'b1, 0, cnt_cpl, 1'b1, what);
  end
  write_then_read(16'h0770, 1'b0, "after the resets under a write gate");
endtask

// A write gate that is high as the channel leaves reset is taken as rising on
// the emptied queue, so GATE_EMPTY must raise CH_ERROR. The gate first rises
// on an empty queue, and its error is cleared and the queue restarted before
// the reset, at a new length and phase each time.
task automatic test_host_reset_irq();
  logic [31:0] cnt_cpl;
  for (int k = 0; k < 8; k++) begin
    string what;
    int host_cycles;
    host_cycles = $urandom_range(40, 2);
    what = $sformatf("%0d-cycle reset under a write gate on an empty queue", host_cycles);
    set_channel_state();
    reg_read(REG_CNT_CPL, cnt_cpl);
    fork
      write_gate_for(1500);
      begin
        wait_ch(100);
        reg_expect(REG_ERR_STATUS, ERR_GATE_HALT, {what, ": ERR_STATUS before the reset"});
        recover();
        reg_write_strb(REG_IRQ_STATUS, 32'h1F, 4'h1);
        reg_expect(REG_IRQ_STATUS, 0, {what, ": IRQ_STATUS before the reset"});
        wait_ch($urandom_range(200, 0));
        port_watch_label = what;
        fork
          reset_channel(host_cycles);
          begin
            wait (rst_ch_n === 1'b0);
            port_watch_start();
          end
        join
      end
    join
    wait_ports_open(what);
    expect_after_reset(1'b1, 0, cnt_cpl, 1'b1, what);
    port_watch_stop();
  end
endtask
