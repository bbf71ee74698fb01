// Krafla-RDC read channel top level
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
    // analog front end
    input  logic [     LANES-1:0][    ADC_W-1:0] adc_sample,
    output logic [      PI_W-1:0]                pi_code,
    output logic [     LANES-1:0]                write_nrz,
    output logic [     LANES-1:0][PRECOMP_W-1:0] write_precomp,
    // servo timing
    input  logic                                 read_gate,
    input  logic                                 write_gate,
    input  logic                                 sector_pulse,
    // registers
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
    // command stream
    input  logic [    AXIS_W-1:0]                cmd_axis_tdata,
    input  logic                                 cmd_axis_tvalid,
    output logic                                 cmd_axis_tready,
    input  logic                                 cmd_axis_tlast,
    // completion stream
    output logic [    AXIS_W-1:0]                cpl_axis_tdata,
    output logic                                 cpl_axis_tvalid,
    input  logic                                 cpl_axis_tready,
    output logic                                 cpl_axis_tlast,
    output logic                                 cpl_axis_tuser,
    output logic                                 irq
);

  // Channel resets
  logic ch_core_rst_n;
  logic ch_port_rst_n;

  // Host interface to sequencer
  logic hif_seq_cmd_valid;
  logic hif_seq_cmd_ready;
  logic [AXIS_W-1:0] hif_seq_cmd_data;
  logic hif_seq_cmd_last;
  logic seq_hif_cpl_valid;
  logic seq_hif_cpl_ready;
  logic [AXIS_W-1:0] seq_hif_cpl_data;
  logic seq_hif_cpl_last;
  logic hif_seq_reg_valid;
  logic seq_hif_reg_ready;
  reg_req_t hif_seq_reg_req;
  logic seq_hif_rsp_valid;
  reg_rsp_t seq_hif_rsp;
  logic hif_seq_host_reset;
  logic seq_hif_error_event;

  // Sequencer to write formatter
  logic seq_wrf_hdr_valid;
  logic seq_wrf_hdr_ready;
  wrf_hdr_t seq_wrf_hdr;
  logic seq_wrf_data_valid;
  logic seq_wrf_data_ready;
  logic [AXIS_W-1:0] seq_wrf_data;
  logic seq_wrf_data_last;
  logic seq_wrf_data_bad;
  logic wrf_seq_cw_ready;
  logic seq_wrf_start;
  logic [PRECOMP_ENTRIES-1:0][PRECOMP_W-1:0] seq_wrf_precomp;
  logic seq_wrf_drop;
  logic wrf_seq_done;
  logic wrf_seq_done_short;
  logic wrf_seq_busy;

  // Sequencer to receive path and scheduler
  logic sched_seq_admit;
  logic [SLOT_W-1:0] sched_seq_slot;
  logic seq_rx_start;
  rx_cmd_t seq_rx_cmd;
  profile_t seq_rx_profile;
  logic [ZONE_FREQ_W-1:0] seq_rx_freq;
  logic seq_rx_freq_known;
  logic tr_seq_freq_valid;
  logic [ZONE_FREQ_W-1:0] tr_seq_freq;
  logic rx_seq_busy;
  logic rx_seq_replay_busy;
  logic sched_seq_cpl_valid;
  logic seq_sched_cpl_ready;
  rd_cpl_t sched_seq_cpl;
  logic seq_sched_data_req;
  logic [RBUF_W-1:0] seq_sched_data_rbuf;
  logic sched_seq_data_valid;
  logic seq_sched_data_ready;
  logic [AXIS_W-1:0] sched_seq_data;
  logic sched_seq_data_last;
  logic [EPOCH_W-1:0] seq_sched_epoch;

  // Cycles from an equalized word to its decisions in timing recovery
  localparam int unsigned TR_DECISION_LATENCY = VITERBI_LATENCY + 1;

  // Adaptation registers
  logic seq_adapt_reg_valid;
  logic adapt_seq_reg_ready;
  reg_req_t seq_adapt_reg_req;
  logic adapt_seq_rsp_valid;
  reg_rsp_t adapt_seq_rsp;

  // Front end, timing and adaptation
  logic fe_eq_valid;
  logic fe_eq_first;
  logic [LANES-1:0][EQ_W-1:0] fe_eq_sample;
  logic [LANES-1:0] fe_eq_erasure;
  logic fe_ta_flag;
  logic adapt_fe_replay_valid;
  logic [LANES-1:0][ADC_W-1:0] adapt_fe_replay_sample;
  logic adapt_fe_tap_valid;
  logic [FIR_TAPS_MAX-1:0][FIR_COEF_W-1:0] adapt_fe_tap;
  logic tr_adapt_valid;
  logic [LANES-1:0] tr_adapt_decision;
  logic [LANES-1:0][EQ_W-1:0] tr_adapt_error;
  logic [LANES-1:0][ADC_W+1:0] fe_adapt_sample;
  logic adapt_rx_target_apply;
  logic [TARGET_TAPS-1:0][TARGET_W-1:0] adapt_rx_target;
  profile_t rx_profile;

  // Detector banks, framer and interleave buffer
  logic ilv_idet_valid;
  logic ilv_idet_ready;
  logic [2*LANES-1:0][EQ_W-1:0] ilv_idet_sample;
  logic [2*LANES-1:0] ilv_idet_erasure;
  logic idet_sync_valid;
  logic idet_sync_ready;
  logic [2*LANES-1:0][LLR_W-1:0] idet_sync_llr;
  logic [2*LANES-1:0] idet_sync_hard;
  logic sync_ilv_valid;
  logic sync_ilv_ready;
  logic [LANES-1:0][LLR_W-1:0] sync_ilv_llr;
  logic [15:0] sync_ilv_index;
  logic sync_sched_done;
  mark_e sync_sched_mark;
  logic [15:0] sync_sched_data_start;
  logic ilv_idet_start;
  logic ilv_gdet_start;
  logic [GLOBAL_PASSES-1:0] sched_ilv_gdet_abort;
  logic [DECODERS-1:0] sched_ilv_ldpc_export;
  logic ilv_gdet_valid;
  logic ilv_gdet_ready;
  logic [GLOBAL_LANES-1:0][EQ_W-1:0] ilv_gdet_sample;
  logic [GLOBAL_LANES-1:0] ilv_gdet_erasure;
  logic [GLOBAL_LANES-1:0][LLR_W-1:0] ilv_gdet_apriori;
  logic gdet_ilv_valid;
  logic gdet_ilv_ready;
  logic [GLOBAL_LANES-1:0][LLR_W-1:0] gdet_ilv_llr;
  // The decoders make the final decisions, so the global bank's are unused
  // verilator lint_off UNUSEDSIGNAL
  logic [GLOBAL_LANES-1:0] gdet_ilv_hard;
  // verilator lint_on UNUSEDSIGNAL

  // Scheduler control
  logic sched_ilv_rx_start;
  logic [SLOT_W-1:0] sched_ilv_rx_slot;
  logic sched_ilv_gdet_start;
  logic [SLOT_W-1:0] sched_ilv_gdet_slot;
  logic [DECODERS-1:0][SLOT_W-1:0] sched_ilv_ldpc_slot;
  logic ilv_sched_rx_done;
  logic ilv_sched_gdet_ready;
  logic [GLOBAL_PASSES-1:0] ilv_sched_gdet_done;
  logic [TARGET_TAPS-1:0][TARGET_W-1:0] sched_gdet_target;
  logic [7:0] sched_gdet_llr_scale;

  // Decoders
  logic [DECODERS-1:0] sched_ldpc_start;
  logic [DECODERS-1:0][2:0] sched_ldpc_local_iters;
  logic [DECODERS-1:0] sched_ldpc_abort;
  logic [DECODERS-1:0] ldpc_sched_busy;
  logic [DECODERS-1:0] ldpc_sched_done;
  logic [DECODERS-1:0] ldpc_sched_converged;
  logic [DECODERS-1:0][2:0] ldpc_sched_iters;
  logic [DECODERS-1:0] ldpc_ilv_load_req;
  logic [DECODERS-1:0] ilv_ldpc_load_valid;
  logic [DECODERS-1:0][7:0] ilv_ldpc_load_circ;
  logic [DECODERS-1:0][DEC_CPC-1:0][CIRC_BITS-1:0][LLR_W-1:0] ilv_ldpc_load_llr;
  logic [DECODERS-1:0] ldpc_ilv_export_valid;
  logic [DECODERS-1:0] ilv_ldpc_export_ready;
  logic [DECODERS-1:0][7:0] ldpc_ilv_export_circ;
  logic [DECODERS-1:0][DEC_CPC-1:0][CIRC_BITS-1:0][LLR_W-1:0] ldpc_ilv_export_llr;
  logic [DECODERS-1:0] ldpc_sched_hd_valid;
  logic [DECODERS-1:0][7:0] ldpc_sched_hd_circ;
  logic [DECODERS-1:0][DEC_CPC-1:0][CIRC_BITS-1:0] ldpc_sched_hd;
  logic [DECODERS-1:0] sched_ldpc_hd_ready;

  kr_hif u_hif (
      .clk_host           (clk_host),
      .rst_host_n         (rst_host_n),
      .clk_ch             (clk_ch),
      .rst_ch_n           (rst_ch_n),
      .ch_core_rst_n      (ch_core_rst_n),
      .ch_port_rst_n      (ch_port_rst_n),
      .apb_psel           (apb_psel),
      .apb_penable        (apb_penable),
      .apb_pwrite         (apb_pwrite),
      .apb_paddr          (apb_paddr),
      .apb_pwdata         (apb_pwdata),
      .apb_pstrb          (apb_pstrb),
      .apb_pprot          (apb_pprot),
      .apb_prdata         (apb_prdata),
      .apb_pready         (apb_pready),
      .apb_pslverr        (apb_pslverr),
      .cmd_axis_tdata     (cmd_axis_tdata),
      .cmd_axis_tvalid    (cmd_axis_tvalid),
      .cmd_axis_tready    (cmd_axis_tready),
      .cmd_axis_tlast     (cmd_axis_tlast),
      .cpl_axis_tdata     (cpl_axis_tdata),
      .cpl_axis_tvalid    (cpl_axis_tvalid),
      .cpl_axis_tready    (cpl_axis_tready),
      .cpl_axis_tlast     (cpl_axis_tlast),
      .cpl_axis_tuser     (cpl_axis_tuser),
      .irq                (irq),
      .hif_seq_cmd_valid  (hif_seq_cmd_valid),
      .hif_seq_cmd_ready  (hif_seq_cmd_ready),
      .hif_seq_cmd_data   (hif_seq_cmd_data),
      .hif_seq_cmd_last   (hif_seq_cmd_last),
      .seq_hif_cpl_valid  (seq_hif_cpl_valid),
      .seq_hif_cpl_ready  (seq_hif_cpl_ready),
      .seq_hif_cpl_data   (seq_hif_cpl_data),
      .seq_hif_cpl_last   (seq_hif_cpl_last),
      .hif_seq_reg_valid  (hif_seq_reg_valid),
      .seq_hif_reg_ready  (seq_hif_reg_ready),
      .hif_seq_reg_req    (hif_seq_reg_req),
      .seq_hif_rsp_valid  (seq_hif_rsp_valid),
      .seq_hif_rsp        (seq_hif_rsp),
      .hif_seq_host_reset (hif_seq_host_reset),
      .seq_hif_error_event(seq_hif_error_event)
  );

  kr_seq #(
      .FIR_TAPS(FIR_TAPS)
  ) u_seq (
      .clk                 (clk_ch),
      .rst_n               (ch_core_rst_n),
      .hif_seq_cmd_valid   (hif_seq_cmd_valid),
      .hif_seq_cmd_ready   (hif_seq_cmd_ready),
      .hif_seq_cmd_data    (hif_seq_cmd_data),
      .hif_seq_cmd_last    (hif_seq_cmd_last),
      .seq_hif_cpl_valid   (seq_hif_cpl_valid),
      .seq_hif_cpl_ready   (seq_hif_cpl_ready),
      .seq_hif_cpl_data    (seq_hif_cpl_data),
      .seq_hif_cpl_last    (seq_hif_cpl_last),
      .hif_seq_reg_valid   (hif_seq_reg_valid),
      .seq_hif_reg_ready   (seq_hif_reg_ready),
      .hif_seq_reg_req     (hif_seq_reg_req),
      .seq_hif_rsp_valid   (seq_hif_rsp_valid),
      .seq_hif_rsp         (seq_hif_rsp),
      .hif_seq_host_reset  (hif_seq_host_reset),
      .seq_hif_error_event (seq_hif_error_event),
      .read_gate           (read_gate),
      .write_gate          (write_gate),
      .sector_pulse        (sector_pulse),
      .seq_wrf_hdr_valid   (seq_wrf_hdr_valid),
      .seq_wrf_hdr_ready   (seq_wrf_hdr_ready),
      .seq_wrf_hdr         (seq_wrf_hdr),
      .seq_wrf_data_valid  (seq_wrf_data_valid),
      .seq_wrf_data_ready  (seq_wrf_data_ready),
      .seq_wrf_data        (seq_wrf_data),
      .seq_wrf_data_last   (seq_wrf_data_last),
      .seq_wrf_data_bad    (seq_wrf_data_bad),
      .wrf_seq_cw_ready    (wrf_seq_cw_ready),
      .seq_wrf_start       (seq_wrf_start),
      .seq_wrf_precomp     (seq_wrf_precomp),
      .seq_wrf_drop        (seq_wrf_drop),
      .wrf_seq_done        (wrf_seq_done),
      .wrf_seq_done_short  (wrf_seq_done_short),
      .wrf_seq_busy        (wrf_seq_busy),
      .sched_seq_admit     (sched_seq_admit),
      .sched_seq_slot      (sched_seq_slot),
      .seq_rx_start        (seq_rx_start),
      .seq_rx_cmd          (seq_rx_cmd),
      .seq_rx_profile      (seq_rx_profile),
      .seq_rx_freq         (seq_rx_freq),
      .seq_rx_freq_known   (seq_rx_freq_known),
      .tr_seq_freq_valid   (tr_seq_freq_valid),
      .tr_seq_freq         (tr_seq_freq),
      .rx_seq_busy         (rx_seq_busy),
      .rx_seq_replay_busy  (rx_seq_replay_busy),
      .sched_seq_cpl_valid (sched_seq_cpl_valid),
      .seq_sched_cpl_ready (seq_sched_cpl_ready),
      .sched_seq_cpl       (sched_seq_cpl),
      .seq_sched_data_req  (seq_sched_data_req),
      .seq_sched_data_rbuf (seq_sched_data_rbuf),
      .sched_seq_data_valid(sched_seq_data_valid),
      .seq_sched_data_ready(seq_sched_data_ready),
      .sched_seq_data      (sched_seq_data),
      .sched_seq_data_last (sched_seq_data_last),
      .seq_sched_epoch     (seq_sched_epoch),
      .seq_adapt_reg_valid (seq_adapt_reg_valid),
      .adapt_seq_reg_ready (adapt_seq_reg_ready),
      .seq_adapt_reg_req   (seq_adapt_reg_req),
      .adapt_seq_rsp_valid (adapt_seq_rsp_valid),
      .adapt_seq_rsp       (adapt_seq_rsp)
  );

  kr_wrf u_wrf (
      .clk               (clk_ch),
      .rst_n             (ch_core_rst_n),
      .port_rst_n        (ch_port_rst_n),
      .seq_wrf_hdr_valid (seq_wrf_hdr_valid),
      .seq_wrf_hdr_ready (seq_wrf_hdr_ready),
      .seq_wrf_hdr       (seq_wrf_hdr),
      .seq_wrf_data_valid(seq_wrf_data_valid),
      .seq_wrf_data_ready(seq_wrf_data_ready),
      .seq_wrf_data      (seq_wrf_data),
      .seq_wrf_data_last (seq_wrf_data_last),
      .seq_wrf_data_bad  (seq_wrf_data_bad),
      .wrf_seq_cw_ready  (wrf_seq_cw_ready),
      .seq_wrf_start     (seq_wrf_start),
      .seq_wrf_precomp   (seq_wrf_precomp),
      .seq_wrf_drop      (seq_wrf_drop),
      .wrf_seq_done      (wrf_seq_done),
      .wrf_seq_done_short(wrf_seq_done_short),
      .wrf_seq_busy      (wrf_seq_busy),
      .write_gate        (write_gate),
      .write_nrz         (write_nrz),
      .write_precomp     (write_precomp)
  );

  kr_fe #(
      .FIR_TAPS(FIR_TAPS)
  ) u_fe (
      .clk                   (clk_ch),
      .rst_n                 (ch_core_rst_n),
      .adc_sample            (adc_sample),
      .read_gate             (read_gate),
      .seq_rx_start          (seq_rx_start),
      .seq_rx_replay         (seq_rx_cmd.replay),
      .seq_rx_profile        (seq_rx_profile),
      .adapt_fe_replay_valid (adapt_fe_replay_valid),
      .adapt_fe_replay_sample(adapt_fe_replay_sample),
      .adapt_fe_tap_valid    (adapt_fe_tap_valid),
      .adapt_fe_tap          (adapt_fe_tap),
      .fe_eq_valid           (fe_eq_valid),
      .fe_eq_first           (fe_eq_first),
      .fe_eq_sample          (fe_eq_sample),
      .fe_eq_erasure         (fe_eq_erasure),
      .fe_ta_flag            (fe_ta_flag),
      .fe_adapt_sample       (fe_adapt_sample)
  );

  // Adapted target in place of the profile's, switched between sectors only
  always_comb begin
    rx_profile = seq_rx_profile;
    if (adapt_rx_target_apply) begin
      rx_profile.target = adapt_rx_target;
    end
  end

  kr_tr u_tr (
      .clk              (clk_ch),
      .rst_n            (ch_core_rst_n),
      .adc_sample       (adc_sample),
      .read_gate        (read_gate),
      .seq_rx_start     (seq_rx_start),
      .seq_rx_cmd       (seq_rx_cmd),
      .seq_rx_profile   (rx_profile),
      .seq_rx_freq      (seq_rx_freq),
      .seq_rx_freq_known(seq_rx_freq_known),
      .fe_eq_valid      (fe_eq_valid),
      .fe_eq_first      (fe_eq_first),
      .fe_eq_sample     (fe_eq_sample),
      .fe_ta_flag       (fe_ta_flag),
      .pi_code          (pi_code),
      .tr_seq_freq_valid(tr_seq_freq_valid),
      .tr_seq_freq      (tr_seq_freq),
      .tr_adapt_valid   (tr_adapt_valid),
      .tr_adapt_decision(tr_adapt_decision),
      .tr_adapt_error   (tr_adapt_error)
  );

  kr_det #(
      .LLR_W    (LLR_W),
      .DET_CORES(DET_CORES),
      .IO_LANES (2 * LANES)
  ) u_det_inline (
      .clk       (clk_ch),
      .rst_n     (ch_core_rst_n),
      .start     (ilv_idet_start),
      .target    (rx_profile.target),
      .llr_scale (seq_rx_profile.llr_scale),
      .in_valid  (ilv_idet_valid),
      .in_ready  (ilv_idet_ready),
      .in_sample (ilv_idet_sample),
      .in_erasure(ilv_idet_erasure),
      .in_apriori('0),
      .out_valid (idet_sync_valid),
      .out_ready (idet_sync_ready),
      .out_llr   (idet_sync_llr),
      .out_hard  (idet_sync_hard)
  );

  kr_det #(
      .LLR_W    (LLR_W),
      .DET_CORES(GLOBAL_CORES),
      .IO_LANES (GLOBAL_LANES)
  ) u_det_global (
      .clk       (clk_ch),
      .rst_n     (ch_core_rst_n),
      .start     (ilv_gdet_start),
      .target    (sched_gdet_target),
      .llr_scale (sched_gdet_llr_scale),
      .in_valid  (ilv_gdet_valid),
      .in_ready  (ilv_gdet_ready),
      .in_sample (ilv_gdet_sample),
      .in_erasure(ilv_gdet_erasure),
      .in_apriori(ilv_gdet_apriori),
      .out_valid (gdet_ilv_valid),
      .out_ready (gdet_ilv_ready),
      .out_llr   (gdet_ilv_llr),
      .out_hard  (gdet_ilv_hard)
  );

  kr_sync #(
      .LLR_W(LLR_W)
  ) u_sync (
      .clk                  (clk_ch),
      .rst_n                (ch_core_rst_n),
      .seq_rx_start         (seq_rx_start),
      .idet_sync_valid      (idet_sync_valid),
      .idet_sync_ready      (idet_sync_ready),
      .idet_sync_llr        (idet_sync_llr),
      .idet_sync_hard       (idet_sync_hard),
      .sync_ilv_valid       (sync_ilv_valid),
      .sync_ilv_ready       (sync_ilv_ready),
      .sync_ilv_llr         (sync_ilv_llr),
      .sync_ilv_index       (sync_ilv_index),
      .sync_sched_done      (sync_sched_done),
      .sync_sched_mark      (sync_sched_mark),
      .sync_sched_data_start(sync_sched_data_start)
  );

  kr_ilv #(
      .LLR_W  (LLR_W),
      .DEC_CPC(DEC_CPC)
  ) u_ilv (
      .clk                  (clk_ch),
      .rst_n                (ch_core_rst_n),
      .sched_ilv_rx_start   (sched_ilv_rx_start),
      .sched_ilv_rx_slot    (sched_ilv_rx_slot),
      .sched_ilv_gdet_start (sched_ilv_gdet_start),
      .sched_ilv_gdet_slot  (sched_ilv_gdet_slot),
      .sched_ilv_gdet_abort (sched_ilv_gdet_abort),
      .sched_ilv_ldpc_slot  (sched_ilv_ldpc_slot),
      .sched_ilv_ldpc_export(sched_ilv_ldpc_export),
      .ilv_sched_rx_done    (ilv_sched_rx_done),
      .ilv_sched_gdet_ready (ilv_sched_gdet_ready),
      .ilv_sched_gdet_done  (ilv_sched_gdet_done),
      .fe_eq_valid          (fe_eq_valid),
      .fe_eq_first          (fe_eq_first),
      .fe_eq_sample         (fe_eq_sample),
      .fe_eq_erasure        (fe_eq_erasure),
      .ilv_idet_valid       (ilv_idet_valid),
      .ilv_idet_ready       (ilv_idet_ready),
      .ilv_idet_start       (ilv_idet_start),
      .ilv_idet_sample      (ilv_idet_sample),
      .ilv_idet_erasure     (ilv_idet_erasure),
      .sync_ilv_valid       (sync_ilv_valid),
      .sync_ilv_ready       (sync_ilv_ready),
      .sync_ilv_llr         (sync_ilv_llr),
      .sync_ilv_index       (sync_ilv_index),
      .sync_ilv_frame_valid (sync_sched_done),
      .sync_ilv_frame_mark  (sync_sched_mark),
      .sync_ilv_frame_start (sync_sched_data_start),
      .ilv_gdet_valid       (ilv_gdet_valid),
      .ilv_gdet_ready       (ilv_gdet_ready),
      .ilv_gdet_start       (ilv_gdet_start),
      .ilv_gdet_sample      (ilv_gdet_sample),
      .ilv_gdet_erasure     (ilv_gdet_erasure),
      .ilv_gdet_apriori     (ilv_gdet_apriori),
      .gdet_ilv_valid       (gdet_ilv_valid),
      .gdet_ilv_ready       (gdet_ilv_ready),
      .gdet_ilv_llr         (gdet_ilv_llr),
      .ldpc_ilv_load_req    (ldpc_ilv_load_req),
      .ilv_ldpc_load_valid  (ilv_ldpc_load_valid),
      .ilv_ldpc_load_circ   (ilv_ldpc_load_circ),
      .ilv_ldpc_load_llr    (ilv_ldpc_load_llr),
      .ldpc_ilv_export_valid(ldpc_ilv_export_valid),
      .ilv_ldpc_export_ready(ilv_ldpc_export_ready),
      .ldpc_ilv_export_circ (ldpc_ilv_export_circ),
      .ldpc_ilv_export_llr  (ldpc_ilv_export_llr)
  );

  // Two decoders, each with its own memories and on its own slot
  for (genvar d = 0; d < DECODERS; d++) begin : g_decoder
    kr_ldpc #(
        .LLR_W  (LLR_W),
        .DEC_CPC(DEC_CPC)
    ) u_ldpc (
        .clk                   (clk_ch),
        .rst_n                 (ch_core_rst_n),
        .sched_ldpc_start      (sched_ldpc_start[d]),
        .sched_ldpc_local_iters(sched_ldpc_local_iters[d]),
        .sched_ldpc_abort      (sched_ldpc_abort[d]),
        .ldpc_sched_busy       (ldpc_sched_busy[d]),
        .ldpc_sched_done       (ldpc_sched_done[d]),
        .ldpc_sched_converged  (ldpc_sched_converged[d]),
        .ldpc_sched_iters      (ldpc_sched_iters[d]),
        .ldpc_ilv_load_req     (ldpc_ilv_load_req[d]),
        .ilv_ldpc_load_valid   (ilv_ldpc_load_valid[d]),
        .ilv_ldpc_load_circ    (ilv_ldpc_load_circ[d]),
        .ilv_ldpc_load_llr     (ilv_ldpc_load_llr[d]),
        .ldpc_ilv_export_valid (ldpc_ilv_export_valid[d]),
        .ilv_ldpc_export_ready (ilv_ldpc_export_ready[d]),
        .ldpc_ilv_export_circ  (ldpc_ilv_export_circ[d]),
        .ldpc_ilv_export_llr   (ldpc_ilv_export_llr[d]),
        .ldpc_sched_hd_valid   (ldpc_sched_hd_valid[d]),
        .ldpc_sched_hd_circ    (ldpc_sched_hd_circ[d]),
        .ldpc_sched_hd         (ldpc_sched_hd[d]),
        .sched_ldpc_hd_ready   (sched_ldpc_hd_ready[d])
    );
  end

  kr_sched #(
      .LLR_W  (LLR_W),
      .DEC_CPC(DEC_CPC)
  ) u_sched (
      .clk                   (clk_ch),
      .rst_n                 (ch_core_rst_n),
      .sector_pulse          (sector_pulse),
      .sched_seq_admit       (sched_seq_admit),
      .sched_seq_slot        (sched_seq_slot),
      .seq_rx_start          (seq_rx_start),
      .seq_rx_cmd            (seq_rx_cmd),
      .seq_rx_profile        (rx_profile),
      .rx_seq_busy           (rx_seq_busy),
      .sched_seq_cpl_valid   (sched_seq_cpl_valid),
      .seq_sched_cpl_ready   (seq_sched_cpl_ready),
      .sched_seq_cpl         (sched_seq_cpl),
      .seq_sched_data_req    (seq_sched_data_req),
      .seq_sched_data_rbuf   (seq_sched_data_rbuf),
      .sched_seq_data_valid  (sched_seq_data_valid),
      .seq_sched_data_ready  (seq_sched_data_ready),
      .sched_seq_data        (sched_seq_data),
      .sched_seq_data_last   (sched_seq_data_last),
      .seq_sched_epoch       (seq_sched_epoch),
      .fe_eq_valid           (fe_eq_valid),
      .fe_eq_first           (fe_eq_first),
      .fe_eq_erasure         (fe_eq_erasure),
      .sync_sched_done       (sync_sched_done),
      .sync_sched_mark       (sync_sched_mark),
      .ilv_sched_rx_done     (ilv_sched_rx_done),
      .ilv_sched_gdet_ready  (ilv_sched_gdet_ready),
      .ilv_sched_gdet_done   (ilv_sched_gdet_done),
      .sched_ilv_rx_start    (sched_ilv_rx_start),
      .sched_ilv_rx_slot     (sched_ilv_rx_slot),
      .sched_ilv_gdet_start  (sched_ilv_gdet_start),
      .sched_ilv_gdet_slot   (sched_ilv_gdet_slot),
      .sched_ilv_gdet_abort  (sched_ilv_gdet_abort),
      .sched_ilv_ldpc_slot   (sched_ilv_ldpc_slot),
      .sched_ilv_ldpc_export (sched_ilv_ldpc_export),
      .sched_gdet_target     (sched_gdet_target),
      .sched_gdet_llr_scale  (sched_gdet_llr_scale),
      .sched_ldpc_start      (sched_ldpc_start),
      .sched_ldpc_local_iters(sched_ldpc_local_iters),
      .sched_ldpc_abort      (sched_ldpc_abort),
      .ldpc_sched_busy       (ldpc_sched_busy),
      .ldpc_ilv_load_req     (ldpc_ilv_load_req),
      .ldpc_sched_done       (ldpc_sched_done),
      .ldpc_sched_converged  (ldpc_sched_converged),
      .ldpc_sched_iters      (ldpc_sched_iters),
      .ldpc_sched_hd_valid   (ldpc_sched_hd_valid),
      .ldpc_sched_hd_circ    (ldpc_sched_hd_circ),
      .ldpc_sched_hd         (ldpc_sched_hd),
      .sched_ldpc_hd_ready   (sched_ldpc_hd_ready)
  );

  kr_adapt #(
      .FIR_TAPS        (FIR_TAPS),
      .LLR_W           (LLR_W),
      .DECISION_LATENCY(TR_DECISION_LATENCY)
  ) u_adapt (
      .clk                   (clk_ch),
      .rst_n                 (ch_core_rst_n),
      .seq_adapt_reg_valid   (seq_adapt_reg_valid),
      .adapt_seq_reg_ready   (adapt_seq_reg_ready),
      .seq_adapt_reg_req     (seq_adapt_reg_req),
      .adapt_seq_rsp_valid   (adapt_seq_rsp_valid),
      .adapt_seq_rsp         (adapt_seq_rsp),
      .adc_sample            (adc_sample),
      .read_gate             (read_gate),
      .seq_rx_start          (seq_rx_start),
      .seq_rx_cmd            (seq_rx_cmd),
      .seq_rx_profile        (seq_rx_profile),
      .rx_seq_replay_busy    (rx_seq_replay_busy),
      .adapt_fe_replay_valid (adapt_fe_replay_valid),
      .adapt_fe_replay_sample(adapt_fe_replay_sample),
      .fe_adapt_sample       (fe_adapt_sample),
      .fe_eq_valid           (fe_eq_valid),
      .fe_eq_first           (fe_eq_first),
      .fe_eq_sample          (fe_eq_sample),
      .fe_ta_flag            (fe_ta_flag),
      .tr_adapt_valid        (tr_adapt_valid),
      .tr_adapt_decision     (tr_adapt_decision),
      .tr_adapt_error        (tr_adapt_error),
      .adapt_fe_tap_valid    (adapt_fe_tap_valid),
      .adapt_fe_tap          (adapt_fe_tap),
      .adapt_rx_target_apply (adapt_rx_target_apply),
      .adapt_rx_target       (adapt_rx_target),
      .idet_sync_valid       (idet_sync_valid),
      .idet_sync_ready       (idet_sync_ready),
      .idet_sync_llr         (idet_sync_llr)
  );

endmodule
