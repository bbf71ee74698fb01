// Channel register file with the eight zone profiles.
// An accepted request is decoded in the next cycle, where a write commits and
// the response leaves from a flop. Requests from 0x800 up are passed to the
// adaptation port with the same handshake and its response returned.
module kr_seq_regs #(
    parameter int unsigned FIR_TAPS = 12
) (
    input logic clk,
    input logic rst_n,

    // register port
    input  logic             hif_seq_reg_valid,
    output logic             seq_hif_reg_ready,
    input  kr_pkg::reg_req_t hif_seq_reg_req,
    output logic             seq_hif_rsp_valid,
    output kr_pkg::reg_rsp_t seq_hif_rsp,

    // adaptation port
    output logic             seq_adapt_reg_valid,
    input  logic             adapt_seq_reg_ready,
    output kr_pkg::reg_req_t seq_adapt_reg_req,
    input  logic             adapt_seq_rsp_valid,
    input  kr_pkg::reg_rsp_t adapt_seq_rsp,

    // status inputs
    input logic                       halted,
    input logic [kr_pkg::CMD_TAG_W:0] entry_count,
    input logic                       receiving,
    input logic                       writing,
    input logic                       replaying,
    input logic [kr_pkg::EPOCH_W-1:0] epoch,

    // events
    input logic [kr_pkg::ERR_BITS-1:0] error_set,
    input logic [                 1:0] gates_ignored,
    input logic                        flushed_event,
    input logic                        epoch_drop_event,
    input logic                        sector_event,

    // zone frequency
    input  logic                           seq_rx_start,
    input  logic                           seq_rx_replay,
    input  logic [     kr_pkg::ZONE_W-1:0] seq_rx_zone,
    input  logic                           tr_seq_freq_valid,
    input  logic [kr_pkg::ZONE_FREQ_W-1:0] tr_seq_freq,
    output logic [kr_pkg::ZONE_FREQ_W-1:0] seq_rx_freq,
    output logic                           seq_rx_freq_known,

    // outputs
    output logic                                 restart,
    output logic             [             63:0] drive_key,
    output kr_pkg::profile_t [kr_pkg::ZONES-1:0] profiles,
    output logic                                 seq_hif_error_event
);
  import kr_pkg::*;

  typedef enum logic [1:0] {
    REG_IDLE,
    REG_LOCAL,
    REG_FORWARD,
    REG_WAIT
  } reg_state_e;

  localparam int unsigned OFFSET_W = 7;

  reg_state_e                  state_q;
  reg_req_t                    req_q;
  logic       [APB_DATA_W-1:0] strb_mask;
  logic       [APB_DATA_W-1:0] read_data;
  logic                        read_error;
  logic                        local_access;
  logic                        local_write;
  logic                        profile_hit;
  logic       [    ZONE_W-1:0] profile_zone;
  logic       [  OFFSET_W-1:0] profile_offset;

  logic       [  ERR_BITS-1:0] error_q;
  logic       [  ERR_BITS-1:0] error_clear;
  logic       [          31:0] key_lo_q;
  logic       [          31:0] key_hi_q;
  logic       [          31:0] count_ignored_q;
  logic       [           1:0] ignored_q;
  logic       [          31:0] count_flushed_q;
  logic       [          31:0] count_epoch_drop_q;
  logic       [          31:0] count_sectors_q;
  profile_t   [     ZONES-1:0] profile_q;

  logic                        zone_freq_hit;
  logic       [    ZONE_W-1:0] zone_freq_zone;
  logic                        zone_freq_write;
  logic       [APB_DATA_W-1:0] zone_freq_word;
  zone_freq_t [     ZONES-1:0] zone_freq_q;
  logic                        writeback_armed_q;
  logic       [    ZONE_W-1:0] writeback_zone_q;

  // Profile word view
  function automatic logic [31:0] profile_word(input profile_t profile,
                                               input logic [OFFSET_W-1:0] offset);
    logic [31:0] word;
    word = '0;
    if (offset < PRF_TARGET) begin
      word[FIR_COEF_W-1:0] = profile.fir_tap[offset[5:2]];
    end else begin
      case (offset)
        PRF_TARGET:
        word = {profile.target[3], profile.target[2], profile.target[1], profile.target[0]};
        PRF_TARGET4: word[7:0] = profile.target[4];
        PRF_AGC: begin
          word[11:0]  = profile.agc_gain_init;
          word[15:12] = profile.agc_shift;
          word[22:16] = profile.agc_amplitude;
        end
        PRF_BASELINE: word[3:0] = profile.baseline_shift;
        PRF_TIMING_ACQ: begin
          word[3:0]   = profile.acq_kp_shift;
          word[7:4]   = profile.acq_ki_shift;
          word[15:8]  = profile.acq_detect;
          word[27:16] = profile.acq_bits;
        end
        PRF_TIMING_TRK: begin
          word[3:0]   = profile.trk_kp_shift;
          word[7:4]   = profile.trk_ki_shift;
          word[27:16] = profile.fallback_bits;
        end
        PRF_ASPERITY: begin
          word[6:0]   = profile.ta_threshold;
          word[15:8]  = profile.ta_guard_before;
          word[23:16] = profile.ta_guard_after;
        end
        PRF_PRECOMP_LO: word[23:0] = profile.precomp[7:0];
        PRF_PRECOMP_HI: word[23:0] = profile.precomp[15:8];
        PRF_LLR_SCALE: word[7:0] = profile.llr_scale;
        PRF_DECODE: begin
          word[1:0]  = profile.global_iters;
          word[6:4]  = profile.local_iters;
          word[10:8] = profile.deadline_pulses;
        end
        default: word = '0;
      endcase
    end
    return word;
  endfunction

  function automatic profile_t profile_store(
      input profile_t profile, input logic [OFFSET_W-1:0] offset, input logic [31:0] word);
    profile_t result;
    result = profile;
    if (offset < PRF_TARGET) begin
      result.fir_tap[offset[5:2]] = word[FIR_COEF_W-1:0];
    end else begin
      case (offset)
        PRF_TARGET: begin
          result.target[0] = word[7:0];
          result.target[1] = word[15:8];
          result.target[2] = word[23:16];
          result.target[3] = word[31:24];
        end
        PRF_TARGET4: result.target[4] = word[7:0];
        PRF_AGC: begin
          result.agc_gain_init = word[11:0];
          result.agc_shift = word[15:12];
          result.agc_amplitude = word[22:16];
        end
        PRF_BASELINE: result.baseline_shift = word[3:0];
        PRF_TIMING_ACQ: begin
          result.acq_kp_shift = word[3:0];
          result.acq_ki_shift = word[7:4];
          result.acq_detect = word[15:8];
          result.acq_bits = word[27:16];
        end
        PRF_TIMING_TRK: begin
          result.trk_kp_shift  = word[3:0];
          result.trk_ki_shift  = word[7:4];
          result.fallback_bits = word[27:16];
        end
        PRF_ASPERITY: begin
          result.ta_threshold = word[6:0];
          result.ta_guard_before = word[15:8];
          result.ta_guard_after = word[23:16];
        end
        PRF_PRECOMP_LO: result.precomp[7:0] = word[23:0];
        PRF_PRECOMP_HI: result.precomp[15:8] = word[23:0];
        PRF_LLR_SCALE: result.llr_scale = word[7:0];
        PRF_DECODE: begin
          result.global_iters = word[1:0];
          result.local_iters = word[6:4];
          result.deadline_pulses = word[10:8];
        end
        default: result = profile;
      endcase
    end
    return result;
  endfunction

  function automatic profile_t profile_reset();
    profile_t profile;
    profile = '0;
    profile.fir_tap = FIR_NOMINAL_TAPS[FIR_TAPS-FIR_TAPS_MIN];
    profile.target[0] = 8'h10;
    profile.target[1] = 8'h20;
    profile.target[2] = 8'h00;
    profile.target[3] = 8'hE0;
    profile.target[4] = 8'hF0;
    profile.agc_gain_init = 12'h100;
    profile.agc_shift = 4'h6;
    profile.agc_amplitude = 7'h40;
    profile.baseline_shift = 4'h8;
    profile.acq_kp_shift = 4'h5;
    profile.acq_ki_shift = 4'h9;
    profile.acq_bits = 12'h080;
    profile.acq_detect = 8'h64;
    profile.trk_kp_shift = 4'h8;
    profile.trk_ki_shift = 4'hE;
    profile.fallback_bits = 12'h400;
    profile.ta_threshold = 7'h64;
    profile.ta_guard_before = 8'h08;
    profile.ta_guard_after = 8'h08;
    profile.llr_scale = 8'h20;
    profile.global_iters = 2'd3;
    profile.local_iters = 3'd4;
    profile.deadline_pulses = 3'd4;
    return profile;
  endfunction

  // Request handshake
  assign seq_hif_reg_ready = (state_q == REG_IDLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= REG_IDLE;
      req_q <= '0;
      seq_hif_rsp_valid <= 1'b0;
      seq_hif_rsp <= '0;
    end else begin
      seq_hif_rsp_valid <= 1'b0;
      case (state_q)
        REG_IDLE: begin
          if (hif_seq_reg_valid) begin
            req_q   <= hif_seq_reg_req;
            state_q <= (hif_seq_reg_req.addr >= ADAPT_BASE) ? REG_FORWARD : REG_LOCAL;
          end
        end
        REG_LOCAL: begin
          seq_hif_rsp_valid <= 1'b1;
          seq_hif_rsp.rdata <= req_q.write ? '0 : read_data;
          seq_hif_rsp.slverr <= read_error;
          state_q <= REG_IDLE;
        end
        REG_FORWARD: begin
          if (adapt_seq_reg_ready) begin
            state_q <= REG_WAIT;
          end
        end
        REG_WAIT: begin
          if (adapt_seq_rsp_valid) begin
            seq_hif_rsp_valid <= 1'b1;
            seq_hif_rsp <= adapt_seq_rsp;
            state_q <= REG_IDLE;
          end
        end
        default: state_q <= REG_IDLE;
      endcase
    end
  end

  assign seq_adapt_reg_valid = (state_q == REG_FORWARD);
  assign seq_adapt_reg_req = req_q;

  // Local decode
  assign local_access = (state_q == REG_LOCAL);
  assign local_write = local_access && req_q.write && !read_error;
  assign profile_hit = (req_q.addr >= PROFILE_BASE) && (req_q.addr < ADAPT_BASE) &&
      (req_q.addr[OFFSET_W-1:0] < (PRF_DECODE + 7'h4));
  assign profile_zone = req_q.addr[OFFSET_W+ZONE_W-1:OFFSET_W];
  assign profile_offset = req_q.addr[OFFSET_W-1:0];

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < APB_STRB_W; byte_index++) begin
      strb_mask[8*byte_index+:8] = {8{req_q.strb[byte_index]}};
    end
  end

  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    if (req_q.addr[1:0] != 2'b00) begin
      read_error = 1'b1;
    end else if (profile_hit) begin
      read_data = profile_word(profile_q[profile_zone], profile_offset);
    end else if (zone_freq_hit) begin
      read_data = zone_freq_word;
    end else begin
      case (req_q.addr)
        REG_CH_CTRL: read_data = '0;
        REG_CH_STATUS: begin
          read_data[0] = halted;
          read_data[8:4] = entry_count;
          read_data[12] = receiving;
          read_data[13] = writing;
          read_data[14] = replaying;
          read_data[17:16] = epoch;
        end
        REG_ERR_STATUS: read_data[ERR_BITS-1:0] = error_q;
        REG_DRIVE_KEY_LO: read_data = key_lo_q;
        REG_DRIVE_KEY_HI: read_data = key_hi_q;
        REG_CNT_GATE_IGNORED: read_data = count_ignored_q;
        REG_CNT_FLUSHED: read_data = count_flushed_q;
        REG_CNT_EPOCH_DROP: read_data = count_epoch_drop_q;
        REG_CNT_SECTORS: read_data = count_sectors_q;
        default: read_error = 1'b1;
      endcase
    end
  end

  // Control and key
  assign restart   = local_write && (req_q.addr == REG_CH_CTRL) && req_q.strb[0] && req_q.wdata[0];
  assign drive_key = {key_hi_q, key_lo_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_lo_q <= '0;
      key_hi_q <= '0;
    end else if (local_write) begin
      if (req_q.addr == REG_DRIVE_KEY_LO) begin
        key_lo_q <= (key_lo_q & ~strb_mask) | (req_q.wdata & strb_mask);
      end
      if (req_q.addr == REG_DRIVE_KEY_HI) begin
        key_hi_q <= (key_hi_q & ~strb_mask) | (req_q.wdata & strb_mask);
      end
    end
  end

  // Error status, set wins over clear
  assign error_clear = (local_write && (req_q.addr == REG_ERR_STATUS)) ?
      (req_q.wdata[ERR_BITS-1:0] & strb_mask[ERR_BITS-1:0]) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
      seq_hif_error_event <= 1'b0;
    end else begin
      error_q <= (error_q & ~error_clear) | error_set;
      seq_hif_error_event <= |(error_set & ~error_q);
    end
  end

  // Counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ignored_q <= '0;
      count_ignored_q <= '0;
      count_flushed_q <= '0;
      count_epoch_drop_q <= '0;
      count_sectors_q <= '0;
    end else begin
      // the gate decision is registered before the wide add, for timing
      ignored_q <= gates_ignored;
      count_ignored_q <= count_ignored_q + 32'(ignored_q);
      if (flushed_event) begin
        count_flushed_q <= count_flushed_q + 1'b1;
      end
      if (epoch_drop_event) begin
        count_epoch_drop_q <= count_epoch_drop_q + 1'b1;
      end
      if (sector_event) begin
        count_sectors_q <= count_sectors_q + 1'b1;
      end
    end
  end

  // Zone profiles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned zone = 0; zone < ZONES; zone++) begin
        profile_q[zone] <= profile_reset();
      end
    end else if (local_write && profile_hit) begin
      profile_q[profile_zone] <= profile_store(
          profile_q[profile_zone],
          profile_offset,
          (profile_word(
              profile_q[profile_zone], profile_offset) & ~strb_mask) | (req_q.wdata & strb_mask)
      );
    end
  end

  assign profiles = profile_q;

  // Zone frequencies. A read that starts arms the write-back of its zone; a
  // software write to that zone during the read, or in its start cycle,
  // disarms it, so the software value stands.
  assign zone_freq_hit = (req_q.addr >= REG_ZONE_FREQ) && (req_q.addr < REG_ZONE_FREQ_END);
  assign zone_freq_zone = req_q.addr[ZONE_W+1:2];
  assign zone_freq_write = local_write && zone_freq_hit;

  always_comb begin
    zone_freq_word = '0;
    zone_freq_word[ZONE_FREQ_KNOWN_BIT] = zone_freq_q[zone_freq_zone].known;
    zone_freq_word[ZONE_FREQ_W-1:0] = zone_freq_q[zone_freq_zone].value;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writeback_armed_q <= 1'b0;
      writeback_zone_q  <= '0;
    end else if (seq_rx_start) begin
      writeback_armed_q <= !seq_rx_replay && !(zone_freq_write && zone_freq_zone == seq_rx_zone);
      writeback_zone_q  <= seq_rx_zone;
    end else if (tr_seq_freq_valid || (zone_freq_write && zone_freq_zone == writeback_zone_q)) begin
      writeback_armed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zone_freq_q <= '0;
    end else begin
      for (int unsigned zone = 0; zone < ZONES; zone++) begin
        if (zone_freq_write && zone_freq_zone == ZONE_W'(zone)) begin
          zone_freq_q[zone].known <= req_q.strb[ZONE_FREQ_KNOWN_BIT/8] ?
              req_q.wdata[ZONE_FREQ_KNOWN_BIT] : zone_freq_q[zone].known;
          zone_freq_q[zone].value <= ZONE_FREQ_W'(
              (zone_freq_word & ~strb_mask) | (req_q.wdata & strb_mask));
        end else if (tr_seq_freq_valid && writeback_armed_q && writeback_zone_q == ZONE_W'(zone)) begin
          zone_freq_q[zone].known <= 1'b1;
          zone_freq_q[zone].value <= tr_seq_freq;
        end
      end
    end
  end

  // The zone's frequency as the read starts
  assign seq_rx_freq = zone_freq_q[seq_rx_zone].value;
  assign seq_rx_freq_known = zone_freq_q[seq_rx_zone].known;

endmodule
