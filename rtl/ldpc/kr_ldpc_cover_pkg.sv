// Cover totals shared by every decoder checker in a simulation
package kr_ldpc_cover_pkg;

  int unsigned checkers;
  int unsigned reported;
  int unsigned short_layer_reads;
  int unsigned converged_rounds;

endpackage
