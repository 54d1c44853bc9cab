// Interpolator checks
module hk_int_sva #(
    parameter integer RESTART_COPIES = 1
) (
    clk,
    rst_n,
    ing_stb,
    time_restart,
    time_restart_early,
    restart_copy,
    strobe_d,
    int_i,
    int_q
);
  `include "hk_defs.vh"
  `include "hk_fe_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic ing_stb;
  input logic time_restart;
  input logic time_restart_early;
  input logic [RESTART_COPIES-1:0] restart_copy;
  input logic [HK_INT_STB_DEPTH:1] strobe_d;
  input logic [HK_LANES*HK_INT_W-1:0] int_i;
  input logic [HK_LANES*HK_INT_W-1:0] int_q;

  // Slot grid, one release every fourth cycle unless a load moves it
  a_strobe_gap1 :
  assert property (@(posedge clk) disable iff (!rst_n) ing_stb |=> !ing_stb || $past(time_restart));
  a_strobe_gap2 :
  assert property (@(posedge clk) disable iff (!rst_n) ing_stb ##1 !time_restart |=> !ing_stb);
  a_strobe_gap3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_stb ##1 !time_restart ##1 !time_restart |=> !ing_stb);

  // A load starts from zero history, so the first released slot is the
  // first to reach the output, 18 cycles later
  a_restart_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      time_restart |=> (int_i == '0 && int_q == '0) [* 18]);

  // Schedule carries at most one slot in any four cycles
  a_schedule_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(strobe_d[4:1]));

  // Restart copies
  assert property (@(posedge clk) disable iff (!rst_n) restart_copy == {RESTART_COPIES{$past(
      time_restart_early
  )}});

endmodule
