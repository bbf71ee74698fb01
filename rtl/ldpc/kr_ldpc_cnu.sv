// Check-node lanes: minimum search over a layer, stored minima and the layer syndrome
module kr_ldpc_cnu
  import kr_pkg::*;
#(
    parameter  int unsigned LLR_W    = 6,
    parameter  int unsigned DEC_CPC  = 2,
    parameter  int unsigned IDX_W    = 5,
    localparam int unsigned MAG_W    = LLR_W,
    localparam int unsigned MINIMA_W = 2 * MAG_W + IDX_W
) (
    input  logic                                           clk,
    // old minima of the layer
    input  logic                                           row_old_load,
    input  logic [CIRC_BITS-1:0][ MINIMA_W-1:0]            minima_read_data,
    output logic [CIRC_BITS-1:0][    MAG_W-1:0]            old_min1,
    output logic [CIRC_BITS-1:0][    MAG_W-1:0]            old_min2,
    output logic [CIRC_BITS-1:0][    IDX_W-1:0]            old_index,
    // syndrome
    input  logic                                           update_en_s4,
    input  logic                                           layer_first_s4,
    input  logic                                           layer_last_s4,
    input  logic [  DEC_CPC-1:0]                           slot_valid_s4,
    input  logic [  DEC_CPC-1:0][CIRC_BITS-1:0]            hd_s4,
    output logic                                           layer_fail,
    // minimum search
    input  logic                                           update_en_s5,
    input  logic                                           layer_first_s5,
    input  logic                                           layer_last_s5,
    input  logic [  DEC_CPC-1:0]                           slot_valid_s5,
    input  logic [  DEC_CPC-1:0][    IDX_W-1:0]            slot_index_s5,
    input  logic [  DEC_CPC-1:0][CIRC_BITS-1:0][MAG_W-1:0] magnitude_s5,
    input  logic [  DEC_CPC-1:0][CIRC_BITS-1:0]            sign_s5,
    output logic [CIRC_BITS-1:0][    MAG_W-1:0]            final_min1,
    output logic [CIRC_BITS-1:0][    MAG_W-1:0]            final_min2,
    output logic [CIRC_BITS-1:0][    IDX_W-1:0]            final_index,
    output logic [CIRC_BITS-1:0]                           final_sign,
    output logic [CIRC_BITS-1:0][ MINIMA_W-1:0]            minima_write_data
);

  // Check state of one lane
  typedef struct packed {
    logic [MAG_W-1:0] min1;
    logic [MAG_W-1:0] min2;
    logic [IDX_W-1:0] index;
    logic             sign;
  } check_t;

  check_t [CIRC_BITS-1:0] running_q;
  check_t [CIRC_BITS-1:0] final_q;
  check_t [CIRC_BITS-1:0] merged;
  logic   [CIRC_BITS-1:0] parity;
  logic   [CIRC_BITS-1:0] parity_q;
  logic   [CIRC_BITS-1:0] parity_final_q;

  // Old minima, held for the whole layer
  always_ff @(posedge clk) begin
    if (row_old_load) begin
      for (int lane = 0; lane < int'(CIRC_BITS); lane++) begin
        {old_min1[lane], old_min2[lane], old_index[lane]} <= minima_read_data[lane];
      end
    end
  end

  // Layer parity of the hard decisions as read
  always_comb begin
    parity = layer_first_s4 ? '0 : parity_q;
    for (int slot = 0; slot < int'(DEC_CPC); slot++) begin
      if (slot_valid_s4[slot]) begin
        parity ^= hd_s4[slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (update_en_s4) begin
      parity_q <= parity;
      if (layer_last_s4) begin
        parity_final_q <= parity;
      end
    end
  end

  assign layer_fail = |parity_final_q;

  // Two smallest magnitudes, the index of the first and the sign product.
  // An empty slot takes no part.
  always_comb begin
    for (int lane = 0; lane < int'(CIRC_BITS); lane++) begin
      check_t state;
      if (layer_first_s5) begin
        state = '{min1: '1, min2: '1, index: '0, sign: 1'b0};
      end else begin
        state = running_q[lane];
      end
      for (int slot = 0; slot < int'(DEC_CPC); slot++) begin
        if (slot_valid_s5[slot]) begin
          if (magnitude_s5[slot][lane] < state.min1) begin
            state.min2  = state.min1;
            state.min1  = magnitude_s5[slot][lane];
            state.index = slot_index_s5[slot];
          end else if (magnitude_s5[slot][lane] < state.min2) begin
            state.min2 = magnitude_s5[slot][lane];
          end
          state.sign ^= sign_s5[slot][lane];
        end
      end
      merged[lane] = state;
    end
  end

  always_ff @(posedge clk) begin
    if (update_en_s5) begin
      running_q <= merged;
      if (layer_last_s5) begin
        final_q <= merged;
      end
    end
  end

  for (genvar lane = 0; lane < int'(CIRC_BITS); lane++) begin : g_final
    assign final_min1[lane]        = final_q[lane].min1;
    assign final_min2[lane]        = final_q[lane].min2;
    assign final_index[lane]       = final_q[lane].index;
    assign final_sign[lane]        = final_q[lane].sign;
    assign minima_write_data[lane] = {final_q[lane].min1, final_q[lane].min2, final_q[lane].index};
  end

endmodule
