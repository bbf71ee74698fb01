// The synthesized kr_rdc under its own name, so that the top-level testbench
// can instantiate it with parameters. The netlist is built at the default
// parameters, and any other set stops the run.
module kr_rdc
  import kr_pkg::*;
#(
    parameter int unsigned LLR_W        = 6,
    parameter int unsigned FIR_TAPS     = 12,
    parameter int unsigned DET_CORES    = 10,
    parameter int unsigned GLOBAL_CORES = 24,
    parameter int unsigned DEC_CPC      = 2
) (
    input  logic                                 clk_ch,
    input  logic                                 rst_ch_n,
    input  logic                                 clk_host,
    input  logic                                 rst_host_n,
    input  logic [     LANES-1:0][    ADC_W-1:0] adc_sample,
    output logic [      PI_W-1:0]                pi_code,
    output logic [     LANES-1:0]                write_nrz,
    output logic [     LANES-1:0][PRECOMP_W-1:0] write_precomp,
    input  logic                                 read_gate,
    input  logic                                 write_gate,
    input  logic                                 sector_pulse,
    input  logic                                 apb_psel,
    input  logic                                 apb_penable,
    input  logic                                 apb_pwrite,
    input  logic [APB_ADDR_W-1:0]                apb_paddr,
    input  logic [APB_DATA_W-1:0]                apb_pwdata,
    input  logic [APB_STRB_W-1:0]                apb_pstrb,
    input  logic [           2:0]                apb_pprot,
    output logic [APB_DATA_W-1:0]                apb_prdata,
    output logic                                 apb_pready,
    output logic                                 apb_pslverr,
    input  logic [    AXIS_W-1:0]                cmd_axis_tdata,
    input  logic                                 cmd_axis_tvalid,
    output logic                                 cmd_axis_tready,
    input  logic                                 cmd_axis_tlast,
    output logic [    AXIS_W-1:0]                cpl_axis_tdata,
    output logic                                 cpl_axis_tvalid,
    input  logic                                 cpl_axis_tready,
    output logic                                 cpl_axis_tlast,
    output logic                                 cpl_axis_tuser,
    output logic                                 irq
);

  initial begin
    if (LLR_W != 6 || FIR_TAPS != 12 || DET_CORES != 10 || GLOBAL_CORES != 24 || DEC_CPC != 2) begin
      $fatal(1, "the netlist is built at the default parameters only");
    end
  end

  kr_rdc_gates u_gates (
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
endmodule
