// Memory macros of the ASAP7 kit and the choice of one for a RAM shape
package kr_ram_macro_pkg;

  // Arrays up to this size stay flops
  localparam int unsigned FLOP_LIMIT_BITS = 4096;

  // Single-port macros (fakeram)
  localparam int unsigned SINGLE_MACROS = 15;
  localparam int unsigned SINGLE_DEPTH[SINGLE_MACROS] = '{
      64,
      64,
      64,
      64,
      128,
      256,
      256,
      256,
      2048,
      32,
      64,
      64,
      256,
      256,
      512
  };
  localparam int unsigned SINGLE_WIDTH[SINGLE_MACROS] = '{
      21,
      25,
      28,
      256,
      64,
      32,
      34,
      256,
      39,
      46,
      20,
      22,
      64,
      128,
      8
  };

  // Two-port macros (fakeregfile, one read and one write port). The kit's
  // 128-word register file is left out: its M4 power stripes start 0.024 um
  // from its pin edge, where the wide-metal rule asks for 0.072 um, so a via
  // that the router drops on a pin breaks spacing. Its depth goes as two
  // 64-word macros, whose stripes keep 0.072 um.
  localparam int unsigned DUAL_MACROS = 2;
  localparam int unsigned DUAL_DEPTH[DUAL_MACROS] = '{32, 64};
  localparam int unsigned DUAL_WIDTH[DUAL_MACROS] = '{46, 64};

  // Cost of one macro: its footprint from the LEF with the 2 um placement
  // halo on every side, in units of 0.01 um^2. Counting the halo keeps a
  // shape from being tiled into many small macros that only save cell area.
  localparam int unsigned SINGLE_COST[SINGLE_MACROS] = '{
      14455,
      17110,
      18630,
      189230,
      53043,
      56856,
      59478,
      327800,
      415070,
      15322,
      14166,
      15033,
      95312,
      182336,
      37628
  };
  localparam int unsigned DUAL_COST[DUAL_MACROS] = '{20966, 39552};

  function automatic int unsigned tiles(int unsigned size, int unsigned tile);
    return (size + tile - 1) / tile;
  endfunction

  function automatic int unsigned pick_single(int unsigned depth, int unsigned width);
    longint unsigned best_cost = '1;
    int unsigned best = 0;
    for (int unsigned m = 0; m < SINGLE_MACROS; m++) begin
      longint unsigned cost;
      cost = longint'(tiles(depth, SINGLE_DEPTH[m])) * tiles(width, SINGLE_WIDTH[m]) *
          SINGLE_COST[m];
      if (cost < best_cost) begin
        best_cost = cost;
        best = m;
      end
    end
    return best;
  endfunction

  function automatic int unsigned pick_dual(int unsigned depth, int unsigned width);
    longint unsigned best_cost = '1;
    int unsigned best = 0;
    for (int unsigned m = 0; m < DUAL_MACROS; m++) begin
      longint unsigned cost;
      cost = longint'(tiles(depth, DUAL_DEPTH[m])) * tiles(width, DUAL_WIDTH[m]) * DUAL_COST[m];
      if (cost < best_cost) begin
        best_cost = cost;
        best = m;
      end
    end
    return best;
  endfunction

endpackage
