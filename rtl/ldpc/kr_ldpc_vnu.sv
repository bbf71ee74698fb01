// Variable-node lanes of one circulant slot: old message, Q, magnitude, new posterior
module kr_ldpc_vnu
  import kr_pkg::*;
#(
    parameter  int unsigned LLR_W  = 6,
    parameter  int unsigned IDX_W  = 5,
    localparam int unsigned POST_W = LLR_W + 2,
    localparam int unsigned ABS_W  = LLR_W + 1,
    localparam int unsigned MAG_W  = LLR_W,
    localparam int unsigned QBUF_W = POST_W + 1
) (
    input  logic                             clk,
    // stage 2: old check message
    input  logic                             old_msg_en,
    input  logic                             old_msg_zero,
    input  logic [    IDX_W-1:0]             old_msg_index,
    input  logic [CIRC_BITS-1:0][ MAG_W-1:0] old_min1,
    input  logic [CIRC_BITS-1:0][ MAG_W-1:0] old_min2,
    input  logic [CIRC_BITS-1:0][ IDX_W-1:0] old_index,
    input  logic [CIRC_BITS-1:0]             old_sign,
    // stage 3: Q
    input  logic                             update_en_s3,
    input  logic [CIRC_BITS-1:0][POST_W-1:0] post_s3,
    // stage 4: magnitude
    input  logic                             update_en_s4,
    output logic [CIRC_BITS-1:0][QBUF_W-1:0] qbuf_write_data,
    output logic [CIRC_BITS-1:0]             hd_s4,
    output logic [CIRC_BITS-1:0][ MAG_W-1:0] magnitude_s5,
    output logic [CIRC_BITS-1:0]             sign_s5,
    // second pass: new message and posterior
    input  logic                             qbuf_data_en,
    input  logic [CIRC_BITS-1:0][QBUF_W-1:0] qbuf_read_data,
    input  logic                             new_msg_en,
    input  logic                             new_msg_valid,
    input  logic [    IDX_W-1:0]             new_msg_index,
    input  logic [CIRC_BITS-1:0][ MAG_W-1:0] final_min1,
    input  logic [CIRC_BITS-1:0][ MAG_W-1:0] final_min2,
    input  logic [CIRC_BITS-1:0][ IDX_W-1:0] final_index,
    input  logic [CIRC_BITS-1:0]             final_sign,
    output logic [CIRC_BITS-1:0][POST_W-1:0] post_new,
    output logic [CIRC_BITS-1:0]             msg_sign_new,
    output logic                             hd_changed
);

  localparam logic signed [POST_W:0] POST_MAX = (POST_W + 1)'((1 << (POST_W - 1)) - 1);

  logic [CIRC_BITS-1:0][POST_W-1:0] old_msg_s3;
  logic [CIRC_BITS-1:0][POST_W-1:0] q_s4;
  logic [CIRC_BITS-1:0][QBUF_W-1:0] qbuf_q;
  logic [CIRC_BITS-1:0]             changed_q;
  logic [CIRC_BITS-1:0][ ABS_W-1:0] absolute;
  logic [CIRC_BITS-1:0][ ABS_W+2:0] seven;
  logic [CIRC_BITS-1:0][ ABS_W-1:0] scaled;
  logic [CIRC_BITS-1:0][ MAG_W-1:0] normalized;
  logic [CIRC_BITS-1:0]             message_negative;
  logic [CIRC_BITS-1:0][POST_W-1:0] message;
  logic [CIRC_BITS-1:0][POST_W-1:0] updated;

  function automatic logic [POST_W-1:0] saturate(input logic signed [POST_W:0] value);
    if (value > POST_MAX) begin
      return POST_W'(POST_MAX);
    end else if (value < -POST_MAX) begin
      return POST_W'(-POST_MAX);
    end
    return POST_W'(value);
  endfunction

  function automatic logic [POST_W-1:0] signed_message(input logic [MAG_W-1:0] magnitude,
                                                       input logic negative);
    logic [POST_W-1:0] extended;
    extended = POST_W'(magnitude);
    return negative ? -extended : extended;
  endfunction

  // Old message
  always_ff @(posedge clk) begin
    if (old_msg_en) begin
      for (int lane = 0; lane < int'(CIRC_BITS); lane++) begin
        if (old_msg_zero) begin
          old_msg_s3[lane] <= '0;
        end else begin
          old_msg_s3[lane] <= signed_message((old_index[lane] == old_msg_index) ? old_min2[lane] :
                                             old_min1[lane], old_sign[lane]);
        end
      end
    end
  end

  // Q = P - R_old
  always_ff @(posedge clk) begin
    if (update_en_s3) begin
      for (int lane = 0; lane < int'(CIRC_BITS); lane++) begin
        q_s4[lane] <= saturate(
            $signed(
                {post_s3[lane][POST_W-1], post_s3[lane]}
            ) - $signed(
                {old_msg_s3[lane][POST_W-1], old_msg_s3[lane]})
        );
        hd_s4[lane] <= post_s3[lane][POST_W-1];
      end
    end
  end

  // Normalized magnitude, floor(7 |Q| / 8) saturated to LLR_W bits
  always_comb begin
    for (int lane = 0; lane < int'(CIRC_BITS); lane++) begin
      absolute[lane]   = q_s4[lane][POST_W-1] ? ABS_W'(-q_s4[lane]) : ABS_W'(q_s4[lane]);
      seven[lane]      = {absolute[lane], 3'b000} - (ABS_W + 3)'(absolute[lane]);
      scaled[lane]     = seven[lane][ABS_W+2:3];
      normalized[lane] = scaled[lane][ABS_W-1] ? '1 : scaled[lane][MAG_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (update_en_s4) begin
      for (int lane = 0; lane < int'(CIRC_BITS); lane++) begin
        magnitude_s5[lane] <= normalized[lane];
        sign_s5[lane]      <= q_s4[lane][POST_W-1];
      end
    end
  end

  for (genvar lane = 0; lane < int'(CIRC_BITS); lane++) begin : g_qbuf
    assign qbuf_write_data[lane] = {hd_s4[lane], q_s4[lane]};
  end

  // Second pass
  always_ff @(posedge clk) begin
    if (qbuf_data_en) begin
      qbuf_q <= qbuf_read_data;
    end
  end

  always_comb begin
    for (int lane = 0; lane < int'(CIRC_BITS); lane++) begin
      message_negative[lane] = final_sign[lane] ^ qbuf_q[lane][POST_W-1];
      message[lane] = signed_message(
        (final_index[lane] == new_msg_index) ? final_min2[lane] : final_min1[lane],
        message_negative[lane]
      );
      updated[lane] = saturate(
        $signed(
            {qbuf_q[lane][POST_W-1], qbuf_q[lane][POST_W-1:0]}
        ) + $signed(
            {message[lane][POST_W-1], message[lane]})
      );
    end
  end

  always_ff @(posedge clk) begin
    if (new_msg_en) begin
      for (int lane = 0; lane < int'(CIRC_BITS); lane++) begin
        post_new[lane]     <= updated[lane];
        msg_sign_new[lane] <= message_negative[lane];
        changed_q[lane]    <= new_msg_valid && (updated[lane][POST_W-1] != qbuf_q[lane][POST_W]);
      end
    end
  end

  assign hd_changed = |changed_q;

endmodule
