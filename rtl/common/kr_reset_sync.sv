// Reset synchronizer, asynchronous assert and release on the second clock edge
module kr_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic sync_rst_n
);

  logic meta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q     <= 1'b0;
      sync_rst_n <= 1'b0;
    end else begin
      meta_q     <= 1'b1;
      sync_rst_n <= meta_q;
    end
  end

endmodule
