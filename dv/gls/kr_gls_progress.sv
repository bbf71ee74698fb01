// Simulated time every 10 us, so that a gate-level run stopped by its time
// limit still shows how far it got
module kr_gls_progress;
  timeunit 1ps; timeprecision 1ps;

  localparam time STEP = 10_000_000;

  initial begin
    forever begin
      #(STEP);
      $display("gate-level progress: %0t ps", $time);
    end
  end
endmodule

bind kr_tb kr_gls_progress u_gls_progress ();
