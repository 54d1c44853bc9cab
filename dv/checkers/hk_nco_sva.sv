// NCO checks
module hk_nco_sva #(
    parameter integer RESTART_COPIES = 1
) (
    clk,
    rst_n,
    time_restart_early,
    restart_copy,
    nco_x
);
  `include "hk_defs.vh"
  `include "hk_fe_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic time_restart_early;
  input logic [RESTART_COPIES-1:0] restart_copy;
  input logic [HK_LANES*HK_X_W-1:0] nco_x;

  // A load clears the whole pipeline
  a_restart_clears :
  assert property (@(posedge clk) disable iff (!rst_n) restart_copy[0] |=> (nco_x == '0) [* 7]);

  // Restart copies
  assert property (@(posedge clk) disable iff (!rst_n) restart_copy == {RESTART_COPIES{$past(
      time_restart_early
  )}});

endmodule
