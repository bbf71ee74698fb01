// Simulation side of the interleave proof: the media map's group entries and
// their transposer banks every cycle, and the interleave table once at time 0
module kr_ilv_map_sva
  import kr_pkg::*;
  import kr_code_pkg::*;
  import kr_ilv_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           restart,
    input logic        [    STREAM_W-1:0] data_start,
    input logic                           advance,
    input logic        [     GROUP_W-1:0] group,
    input logic signed [     LOCAL_W-1:0] local_index,
    input logic        [GLOBAL_LANES-1:0] data_mask
);

  localparam int unsigned GROUP = GROUP_ENTRIES;

  // Our own count of the stream bit of lane 0
  logic started_q;
  int   stream_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      stream_q  <= 0;
    end else if (restart) begin
      started_q <= 1'b1;
      stream_q  <= -int'(data_start);
    end else if (advance) begin
      stream_q <= stream_q + int'(GLOBAL_LANES);
    end
  end

  // Media index of a lane from its stream bit
  function automatic int media_index(input int lane);
    int relative;
    relative = stream_q + lane;
    return (relative >= int'(BLOCK0_BITS)) ? relative - int'(MARK_BITS) : relative;
  endfunction

  function automatic logic entries_right();
    for (int i = 0; i < GLOBAL_LANES; i++) begin
      if (data_mask[i] && (int'(group) * int'(GROUP) + int'(local_index) + i != media_index(
              i
          ))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic banks_apart();
    logic [2*TRANSPOSE_BANKS-1:0] used;
    used = '0;
    for (int i = 0; i < GLOBAL_LANES; i++) begin
      if (data_mask[i]) begin
        int entry;
        int bank;
        entry = int'(local_index) + i;
        bank  = (entry >= int'(GROUP)) ? (entry - int'(GROUP)) % TRANSPOSE_BANKS + TRANSPOSE_BANKS :
            entry % TRANSPOSE_BANKS;
        if (used[bank]) begin
          return 1'b0;
        end
        used[bank] = 1'b1;
      end
    end
    return 1'b1;
  endfunction

  a_media_entries :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> entries_right())
  else $error("media map: a data lane's group entry is not its media index");

  a_media_banks :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> banks_apart())
  else $error("media map: two data lanes of a beat share a transposer bank");

  // The interleave table maps the 37,440 media bits onto distinct circulant bits
  initial begin
    bit taken[CODE_CIRCS][CIRC_BITS];
    int repeats;
    int short_taken;
    repeats = 0;
    short_taken = 0;
    for (int d = 0; d < MEDIA_BITS; d++) begin
      int p;
      int c;
      int o;
      p = d % MEDIA_CIRCS;
      c = (p < SHORT_CIRC) ? p : p + 1;
      o = (d / MEDIA_CIRCS + 24 * int'(ILV_SKEW[c])) % CIRC_BITS;
      if (taken[c][o]) begin
        repeats++;
      end
      taken[c][o] = 1'b1;
    end
    for (int o = 0; o < CIRC_BITS; o++) begin
      short_taken += int'(taken[SHORT_CIRC][o]);
    end
    a_interleave_bijection :
    assert (repeats == 0 && short_taken == 0)
    else $error("interleave: %0d circulant bits taken twice", repeats);
  end

endmodule
