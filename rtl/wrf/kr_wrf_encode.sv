// QC-LDPC parity encoder for one codeword buffer.
// We read one even and one odd info circulant per cycle, rotate each by the shifts of its
// four block rows and add them into 24 row accumulators. Column 172 is then the sum of all
// row syndromes, and the other parity circulants follow one per cycle down the dual
// diagonal. The barrel rotations are split over two pipeline stages.
module kr_wrf_encode
  import kr_pkg::*;
  import kr_code_pkg::*;
#(
    parameter int unsigned ADDR_W = 7
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start,
    output logic                 busy,
    output logic                 done,
    // codeword buffer port, even and odd bank
    output logic                 ram_even_en,
    output logic                 ram_odd_en,
    output logic                 ram_we,
    output logic [   ADDR_W-1:0] ram_addr,
    output logic [CIRC_BITS-1:0] ram_wdata,
    input  logic [CIRC_BITS-1:0] ram_even_rdata,
    input  logic [CIRC_BITS-1:0] ram_odd_rdata
);

  localparam int unsigned ROWS = CODE_ROWS;
  localparam int unsigned WEIGHT = 4;
  localparam int unsigned EDGE_SLOTS = 2 * WEIGHT;
  localparam int unsigned PAIRS = INFO_CIRCS / 2;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned SHIFT_W = $clog2(CIRC_BITS);
  localparam int unsigned LOW_STAGES = SHIFT_W / 2;
  localparam int unsigned STEP_W = $clog2(PARITY_CIRCS);
  localparam int unsigned FIRST_PARITY = INFO_CIRCS;

  typedef struct packed {
    logic used;
    logic [ROW_W-1:0] row;
    logic [SHIFT_W-1:0] shift;
  } edge_t;

  // Rows of parity column 172: none, shift 0 or the one non-zero shift
  typedef enum logic [1:0] {
    TERM_NONE,
    TERM_PLAIN,
    TERM_ROTATED
  } term_e;

  typedef enum logic [2:0] {
    ENC_IDLE,
    ENC_READ,
    ENC_DRAIN,
    ENC_SOLVE,
    ENC_FLUSH
  } enc_state_e;

  // Column edges padded to a power of two, so no read can pass the end of the table
  localparam int unsigned TABLE_COLUMNS = 2 ** (ADDR_W + 1);

  typedef edge_t [TABLE_COLUMNS-1:0][WEIGHT-1:0] edge_table_t;
  typedef term_e [2**STEP_W-1:0] term_table_t;

  // The functions work on a local copy of the base matrix because element reads of the
  // package array are slow to elaborate in some tools.
  function automatic edge_table_t build_edges();
    edge_table_t value;
    shortint base[CODE_ROWS][CODE_COLS];
    int unsigned slot;
    base = BASE_SHIFT;
    for (int c = 0; c < int'(TABLE_COLUMNS); c++) begin
      for (int w = 0; w < int'(WEIGHT); w++) value[c][w] = '0;
    end
    for (int c = 0; c < int'(INFO_CIRCS); c++) begin
      slot = 0;
      for (int r = 0; r < int'(ROWS); r++) begin
        if (base[r][c] >= 0 && slot < WEIGHT) begin
          value[c][slot].used  = 1'b1;
          value[c][slot].row   = ROW_W'(r);
          value[c][slot].shift = SHIFT_W'(base[r][c]);
          slot++;
        end
      end
    end
    return value;
  endfunction

  function automatic term_table_t build_terms();
    term_table_t value;
    shortint base[CODE_ROWS][CODE_COLS];
    base  = BASE_SHIFT;
    value = {(2 ** STEP_W) {TERM_NONE}};
    for (int r = 0; r < int'(ROWS); r++) begin
      if (base[r][FIRST_PARITY] == 0) value[r] = TERM_PLAIN;
      else if (base[r][FIRST_PARITY] > 0) value[r] = TERM_ROTATED;
    end
    return value;
  endfunction

  // Rows 0 and 23 carry the same non-zero shift of parity column 172
  function automatic int unsigned parity_shift();
    shortint base[CODE_ROWS][CODE_COLS];
    base = BASE_SHIFT;
    return int'(base[0][FIRST_PARITY]);
  endfunction

  localparam edge_table_t EDGES = build_edges();
  localparam term_table_t TERMS = build_terms();
  localparam int unsigned PARITY_SHIFT = parity_shift();

  function automatic logic [CIRC_BITS-1:0] rotate_down(input logic [CIRC_BITS-1:0] value,
                                                       input int unsigned amount);
    return (value >> amount) | (value << (CIRC_BITS - amount));
  endfunction

  // The edge lookup is selected by a one-hot copy of the pair count, split
  // into low and high digits, because a lookup addressed by the binary count
  // did not fit the cycle behind the count's fan-out.
  localparam int unsigned HOT_LOW = 8;
  localparam int unsigned HOT_HIGH = 2 ** ADDR_W / HOT_LOW;

  enc_state_e state_q;
  logic [ADDR_W-1:0] pair_q;
  logic [HOT_LOW-1:0] pair_low_q;
  logic [HOT_HIGH-1:0] pair_high_q;
  logic [STEP_W-1:0] step_q;

  edge_t [EDGE_SLOTS-1:0] edge_lookup;

  logic s1_valid_q;
  logic s1_odd_zero_q;
  edge_t [EDGE_SLOTS-1:0] s1_edges_q;

  logic s2_valid_q;
  edge_t [EDGE_SLOTS-1:0] s2_edges_q;
  logic [EDGE_SLOTS-1:0][CIRC_BITS-1:0] s2_rotated_q;

  logic s3_valid_q;
  logic [EDGE_SLOTS-1:0][ROWS-1:0] s3_rows_q;
  logic [EDGE_SLOTS-1:0][CIRC_BITS-1:0] s3_rotated_q;

  logic [ROWS-1:0][CIRC_BITS-1:0] acc_q;
  logic [CIRC_BITS-1:0] parity_head_q;
  logic [CIRC_BITS-1:0] chain_q;
  logic [CIRC_BITS-1:0] chain_d;
  logic [CIRC_BITS-1:0] syndrome_sum;
  logic [CIRC_BITS-1:0] term;

  logic wr_valid_q;
  logic wr_odd_q;
  logic wr_last_q;
  logic [ADDR_W-1:0] wr_addr_q;

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ENC_IDLE;
      pair_q  <= '0;
      step_q  <= '0;
    end else begin
      unique case (state_q)
        ENC_IDLE: begin
          if (start) begin
            state_q <= ENC_READ;
            pair_q  <= '0;
          end
        end
        ENC_READ: begin
          pair_q <= pair_q + 1'b1;
          if (pair_q == ADDR_W'(PAIRS - 1)) state_q <= ENC_DRAIN;
        end
        ENC_DRAIN: begin
          if (!s1_valid_q && !s2_valid_q && !s3_valid_q) begin
            state_q <= ENC_SOLVE;
            step_q  <= '0;
          end
        end
        ENC_SOLVE: begin
          step_q <= step_q + 1'b1;
          if (step_q == STEP_W'(PARITY_CIRCS - 1)) state_q <= ENC_FLUSH;
        end
        ENC_FLUSH: state_q <= ENC_IDLE;
        default:   state_q <= ENC_IDLE;
      endcase
    end
  end

  assign busy = (state_q != ENC_IDLE);

  // One-hot pair count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_low_q  <= HOT_LOW'(1);
      pair_high_q <= HOT_HIGH'(1);
    end else if (state_q == ENC_IDLE && start) begin
      pair_low_q  <= HOT_LOW'(1);
      pair_high_q <= HOT_HIGH'(1);
    end else if (state_q == ENC_READ) begin
      pair_low_q <= {pair_low_q[HOT_LOW-2:0], pair_low_q[HOT_LOW-1]};
      if (pair_low_q[HOT_LOW-1]) begin
        pair_high_q <= {pair_high_q[HOT_HIGH-2:0], pair_high_q[HOT_HIGH-1]};
      end
    end
  end

  // Edge lookup
  always_comb begin
    edge_lookup = '0;
    for (int pair = 0; pair < int'(PAIRS); pair++) begin
      if (pair_high_q[pair/HOT_LOW] && pair_low_q[pair%HOT_LOW]) begin
        for (int slot = 0; slot < int'(EDGE_SLOTS); slot++) begin
          edge_lookup[slot] |= EDGES[2*pair+slot/WEIGHT][slot%WEIGHT];
        end
      end
    end
  end

  // Stage 1: edge lookup beside the RAM read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= (state_q == ENC_READ);
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ENC_READ) begin
      s1_edges_q <= edge_lookup;
      s1_odd_zero_q <= (pair_q == ADDR_W'(SHORT_CIRC / 2));
    end
  end

  // Stage 2: low half of each rotation. The shortened circulant is forced to zero because
  // its word in the RAM is never written.
  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      for (int slot = 0; slot < int'(EDGE_SLOTS); slot++) begin
        logic [CIRC_BITS-1:0] value;
        edge_t entry;
        entry = s1_edges_q[slot];
        if (slot < int'(WEIGHT)) value = ram_even_rdata;
        else value = s1_odd_zero_q ? '0 : ram_odd_rdata;
        for (int b = 0; b < int'(LOW_STAGES); b++) begin
          if (entry.shift[b]) value = rotate_down(value, 1 << b);
        end
        s2_rotated_q[slot] <= value;
        s2_edges_q[slot]   <= entry;
      end
    end
  end

  // Stage 3: high half of each rotation, row decode
  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      for (int slot = 0; slot < int'(EDGE_SLOTS); slot++) begin
        logic [CIRC_BITS-1:0] value;
        value = s2_rotated_q[slot];
        for (int b = LOW_STAGES; b < int'(SHIFT_W); b++) begin
          if (s2_edges_q[slot].shift[b]) value = rotate_down(value, 1 << b);
        end
        s3_rotated_q[slot] <= value;
        for (int r = 0; r < int'(ROWS); r++) begin
          s3_rows_q[slot][r] <= s2_edges_q[slot].used && (s2_edges_q[slot].row == ROW_W'(r));
        end
      end
    end
  end

  // Row accumulators, then the dual-diagonal solve shifts them out one row per step
  always_comb begin
    syndrome_sum = '0;
    for (int r = 0; r < int'(ROWS); r++) syndrome_sum ^= acc_q[r];
  end

  always_comb begin
    unique case (TERMS[step_q-1'b1])
      TERM_PLAIN: term = parity_head_q;
      TERM_ROTATED: term = rotate_down(parity_head_q, PARITY_SHIFT);
      default: term = '0;
    endcase
  end

  assign chain_d = (step_q == '0) ? syndrome_sum :
                   acc_q[0] ^ term ^ ((step_q == STEP_W'(1)) ? '0 : chain_q);

  always_ff @(posedge clk) begin
    if (state_q == ENC_IDLE && start) begin
      acc_q <= '0;
    end else if (s3_valid_q) begin
      for (int r = 0; r < int'(ROWS); r++) begin
        logic [CIRC_BITS-1:0] sum;
        sum = acc_q[r];
        for (int slot = 0; slot < int'(EDGE_SLOTS); slot++) begin
          if (s3_rows_q[slot][r]) sum ^= s3_rotated_q[slot];
        end
        acc_q[r] <= sum;
      end
    end else if (state_q == ENC_SOLVE && step_q != '0) begin
      for (int r = 0; r < int'(ROWS) - 1; r++) acc_q[r] <= acc_q[r+1];
      acc_q[ROWS-1] <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ENC_SOLVE) begin
      chain_q <= chain_d;
      if (step_q == '0) parity_head_q <= syndrome_sum;
    end
  end

  // Parity write-back, one circulant per cycle alternating banks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
      wr_odd_q   <= 1'b0;
      wr_last_q  <= 1'b0;
      wr_addr_q  <= '0;
    end else begin
      wr_valid_q <= (state_q == ENC_SOLVE);
      wr_odd_q   <= step_q[0];
      wr_last_q  <= (state_q == ENC_SOLVE) && (step_q == STEP_W'(PARITY_CIRCS - 1));
      wr_addr_q  <= ADDR_W'(FIRST_PARITY / 2) + ADDR_W'(step_q >> 1);
    end
  end

  assign ram_even_en = (state_q == ENC_READ) || (wr_valid_q && !wr_odd_q);
  assign ram_odd_en = (state_q == ENC_READ) || (wr_valid_q && wr_odd_q);
  assign ram_we = wr_valid_q;
  assign ram_addr = wr_valid_q ? wr_addr_q : pair_q;
  assign ram_wdata = chain_q;
  assign done = wr_valid_q && wr_last_q;

endmodule
