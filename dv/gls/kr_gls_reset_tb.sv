// Reset of the synthesized kr_rdc from unknown flop values. The inputs sit
// idle, the host domain leaves reset first and the channel domain after it
// (the other way round with +channel_first), and from then on every control
// output must be known on every clock edge, also through a later reset of each
// domain alone.
module kr_gls_reset_tb;
  timeunit 1ps; timeprecision 1ps;

  import kr_pkg::*;

  localparam int CH_PERIOD = 2083;
  localparam int HOST_PERIOD = 4167;
  localparam int RESET_CYCLES = 32;
  localparam int SETTLE_CYCLES = 16;
  localparam int WATCH_CYCLES = 2000;

  logic clk_ch = 1'b0;
  logic clk_host = 1'b0;
  logic rst_ch_n;
  logic rst_host_n;

  logic [LANES-1:0][ADC_W-1:0] adc_sample;
  logic [PI_W-1:0] pi_code;
  logic [LANES-1:0] write_nrz;
  logic [LANES-1:0][PRECOMP_W-1:0] write_precomp;
  logic read_gate;
  logic write_gate;
  logic sector_pulse;

  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [APB_STRB_W-1:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;

  logic [AXIS_W-1:0] cmd_axis_tdata;
  logic cmd_axis_tvalid;
  logic cmd_axis_tready;
  logic cmd_axis_tlast;
  logic [AXIS_W-1:0] cpl_axis_tdata;
  logic cpl_axis_tvalid;
  logic cpl_axis_tready;
  logic cpl_axis_tlast;
  logic cpl_axis_tuser;
  logic irq;

  always #(CH_PERIOD / 2) clk_ch = !clk_ch;
  always #(HOST_PERIOD / 2) clk_host = !clk_host;

  kr_rdc dut (
      .clk_ch         (clk_ch),
      .rst_ch_n       (rst_ch_n),
      .clk_host       (clk_host),
      .rst_host_n     (rst_host_n),
      .adc_sample     (adc_sample),
      .pi_code        (pi_code),
      .write_nrz      (write_nrz),
      .write_precomp  (write_precomp),
      .read_gate      (read_gate),
      .write_gate     (write_gate),
      .sector_pulse   (sector_pulse),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_pprot      (apb_pprot),
      .apb_prdata     (apb_prdata),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
      .cmd_axis_tdata (cmd_axis_tdata),
      .cmd_axis_tvalid(cmd_axis_tvalid),
      .cmd_axis_tready(cmd_axis_tready),
      .cmd_axis_tlast (cmd_axis_tlast),
      .cpl_axis_tdata (cpl_axis_tdata),
      .cpl_axis_tvalid(cpl_axis_tvalid),
      .cpl_axis_tready(cpl_axis_tready),
      .cpl_axis_tlast (cpl_axis_tlast),
      .cpl_axis_tuser (cpl_axis_tuser),
      .irq            (irq)
  );

  // Control outputs of each domain
  logic host_checked = 1'b0;
  logic channel_checked = 1'b0;
  int errors = 0;

  wire host_unknown = $isunknown(
      {
        apb_pready,
        apb_pslverr,
        cmd_axis_tready,
        cpl_axis_tvalid,
        cpl_axis_tlast,
        cpl_axis_tuser,
        irq
      }
  );
  wire channel_unknown = $isunknown({pi_code, write_nrz, write_precomp});

  always @(posedge clk_host) begin
    if (host_checked && host_unknown) begin
      errors++;
      if (errors <= 10) begin
        $error(
            "host control output unknown: pready %b pslverr %b cmd_tready %b cpl_tvalid %b cpl_tlast %b cpl_tuser %b irq %b",
            apb_pready, apb_pslverr, cmd_axis_tready, cpl_axis_tvalid, cpl_axis_tlast,
            cpl_axis_tuser, irq);
      end
    end
  end

  always @(posedge clk_ch) begin
    if (channel_checked && channel_unknown) begin
      errors++;
      if (errors <= 10) begin
        $error("channel control output unknown: pi_code %b write_nrz %b write_precomp %b", pi_code,
               write_nrz, write_precomp);
      end
    end
  end

  task automatic release_host();
    repeat (RESET_CYCLES) @(posedge clk_host);
    #1 rst_host_n = 1'b1;
    repeat (SETTLE_CYCLES) @(posedge clk_host);
    #1 host_checked = 1'b1;
    $display("host domain out of reset at %0t ps", $time);
  endtask

  task automatic release_channel();
    repeat (RESET_CYCLES) @(posedge clk_ch);
    #1 rst_ch_n = 1'b1;
    repeat (SETTLE_CYCLES) @(posedge clk_ch);
    #1 channel_checked = 1'b1;
    $display("channel domain out of reset at %0t ps", $time);
  endtask

  initial begin
    rst_ch_n = 1'b0;
    rst_host_n = 1'b0;
    adc_sample = '0;
    read_gate = 1'b0;
    write_gate = 1'b0;
    sector_pulse = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    cmd_axis_tdata = '0;
    cmd_axis_tvalid = 1'b0;
    cmd_axis_tlast = 1'b0;
    cpl_axis_tready = 1'b1;

    // Both domains from unknown values. Released first, the channel logic
    // stays in reset until the host domain is out of it.
    if ($test$plusargs("channel_first")) begin
      release_channel();
      release_host();
    end else begin
      release_host();
      release_channel();
    end
    repeat (WATCH_CYCLES) @(posedge clk_ch);

    // Channel reset alone. The checks stay on, because the write outputs are
    // cleared at once and the PI code returns to 0 as the channel logic enters
    // reset, while the host side closes its ports from known registers.
    #1 rst_ch_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk_ch);
    #1 rst_ch_n = 1'b1;
    $display("channel reset alone released at %0t ps", $time);
    repeat (WATCH_CYCLES) @(posedge clk_ch);

    // Host reset alone
    @(posedge clk_host);
    #1 rst_host_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk_host);
    #1 rst_host_n = 1'b1;
    $display("host reset alone released at %0t ps", $time);
    repeat (WATCH_CYCLES) @(posedge clk_ch);

    if (errors == 0) begin
      $display("PASS: every control output known for %0d channel cycles after each reset",
               WATCH_CYCLES);
    end else begin
      $display("FAIL: %0d unknown control outputs", errors);
    end
    $finish;
  end
endmodule
